// Capture ring and acquisition: job, ring reads and result
interface bdg_acq_if;
  import bdg_pkg::*;

  // Job: one window to search
  logic                           job_valid;
  logic                           job_ready;
  bdg_desc_t                      job_desc;

  // Read request, indices relative to the window's first sample
  logic                           req_valid;
  logic                           req_ready;
  logic        [RING_INDEX_W-1:0] req_start;
  logic        [RING_INDEX_W-1:0] req_count;

  // Read data
  logic                           rd_valid;
  logic                           rd_ready;
  bdg_sample_t                    rd_sample;
  logic                           rd_last;

  // Result: the job's descriptor with the acquisition fields filled
  logic                           res_valid;
  logic                           res_ready;
  bdg_desc_t                      res_desc;

  modport cap(
      output job_valid, job_desc, req_ready, rd_valid, rd_sample, rd_last, res_ready,
      input job_ready, req_valid, req_start, req_count, rd_ready, res_valid, res_desc
  );
  modport acq(
      input job_valid, job_desc, req_ready, rd_valid, rd_sample, rd_last, res_ready,
      output job_ready, req_valid, req_start, req_count, rd_ready, res_valid, res_desc
  );
endinterface
