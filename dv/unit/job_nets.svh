// the jobs, lag pairs and ends from the correlator to the solver

logic                       ctx_free;
logic                       job_valid;
job_t                       job;
logic                       lag_valid;
lag_pair_t                  lag;
logic                       end_valid;
job_end_t                   job_end;
