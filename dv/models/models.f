// macro simulation models, paths relative to the repository root
dv/models/bcr_regfile_model.sv
dv/models/fakeregfile_32x46.sv
dv/models/fakeregfile_64x64.sv
dv/models/fakeregfile_128x64.sv
dv/models/fakeram7_256x32.sv
