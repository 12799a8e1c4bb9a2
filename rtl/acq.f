rtl/acq/bdg_acq_tables_pkg.sv
rtl/acq/bdg_acq_div.sv
rtl/acq/bdg_acq_frac_div.sv
rtl/acq/bdg_acq_mul.sv
rtl/acq/bdg_acq_isqrt.sv
rtl/acq/bdg_acq_cordic.sv
rtl/acq/bdg_acq_delay.sv
rtl/acq/bdg_acq_fft_stage.sv
rtl/acq/bdg_acq_twiddle.sv
rtl/acq/bdg_acq_fft.sv
rtl/acq/bdg_acq_lanes.sv
rtl/acq/bdg_acq_turn.sv
rtl/acq/bdg_acq_mag.sv
rtl/acq/bdg_acq_det.sv
rtl/acq/bdg_acq_chip.sv
rtl/acq/bdg_acq_post.sv
rtl/acq/bdg_acq.sv
