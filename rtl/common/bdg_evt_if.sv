// Event pulses from the chain to the counters and interrupt logic
interface bdg_evt_if;
  import bdg_pkg::*;

  // Capture ring
  logic        overrun;
  logic [15:0] overrun_samples;

  // Acquisition
  logic        detected;

  // Output
  logic        frame;
  logic        frame_crc_fail;
  logic        frame_parity_fail;
  logic        status;
  logic        status_page;

  modport cap(output overrun, overrun_samples);
  modport acq(output detected);
  modport out(output frame, frame_crc_fail, frame_parity_fail, status, status_page);
  modport ctl(
      input overrun, overrun_samples, detected, frame, frame_crc_fail,
      frame_parity_fail, status, status_page
  );
endinterface
