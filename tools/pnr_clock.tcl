# Keeps the virtual clock of the unit ports at the arrival of the unit's own
# clock tree from here on. It is a command of laypnr, not of OpenROAD.
align_virtual_clocks -follow unit_clk
