// Tenant isolation checker on every lane

bind mcx_gcm_lane mcx_isolation_lane_chk u_isolation_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .job_valid      (lane_job.valid),
    .job_ready      (lane_job.ready),
    .job_head       (lane_job.job.head),
    .job_keys       (lane_job.keys),
    .core_job_valid (core_job_valid),
    .core_job_ready (core_job_ready),
    .core_job_chacha(core_job_chacha),
    .core_job_key   (core_job_key)
);
