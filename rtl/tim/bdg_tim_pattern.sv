// Known preamble pattern for the timing detector. We step once per on-time
// output and tell whether the detector may use it: never for the first, only
// at known transitions inside the preamble, always after it. In PM mode the
// outputs are chips, the preamble is 2NP of them, and the pattern is the
// preamble bit of the chip's symbol times (-1)^chip.
module bdg_tim_pattern
  import bdg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                   clear,
    input logic                                   step,
    input logic              [    PRE_LFSR_W-1:0] pre_seed,
    input logic              [    PRE_LFSR_W-1:0] pre_poly,
    input logic              [PREAMBLE_LEN_W-1:0] preamble_len,
    input bdg_carrier_prof_t                      carrier,

    output logic gate
);

  localparam int KNOWN_W = PREAMBLE_LEN_W + SC_CYCLES_W + 1;
  localparam int PHASE_W = SC_CYCLES_W + 1;

  logic [KNOWN_W-1:0] known_len;
  logic [PHASE_W-1:0] last_phase;
  logic pm;

  logic [KNOWN_W-1:0] count;
  logic [PHASE_W-1:0] phase;
  logic [PRE_LFSR_W-1:0] lfsr;
  logic prev_bit;

  // Preamble length in outputs, from the held START descriptor
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      known_len <= '0;
      last_phase <= '0;
      pm <= 1'b0;
    end else begin
      pm <= (carrier.mode == CARRIER_PM);
      last_phase <= {carrier.sc_cycles, 1'b0} - PHASE_W'(1);
      if (carrier.mode == CARRIER_PM) begin
        known_len <= (KNOWN_W'(carrier.sc_cycles) * KNOWN_W'(preamble_len)) << 1;
      end else begin
        known_len <= KNOWN_W'(preamble_len);
      end
    end
  end

  // Sign changes of the known pattern
  logic in_pre;
  logic symbol_end;
  logic changes;
  assign in_pre = (count < known_len);
  assign symbol_end = !pm || (phase == last_phase);
  always_comb begin
    if (!pm) changes = (lfsr[0] != prev_bit);
    else if (phase != '0) changes = 1'b1;
    else changes = (lfsr[0] == prev_bit);
  end
  assign gate = (count != '0) && (!in_pre || changes);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
      phase <= '0;
      lfsr <= '0;
      prev_bit <= 1'b0;
    end else if (clear) begin
      count <= '0;
      phase <= '0;
      lfsr <= pre_seed;
      prev_bit <= 1'b0;
    end else if (step) begin
      count <= (count == '1) ? count : count + KNOWN_W'(1);
      if (in_pre) begin
        phase <= symbol_end ? '0 : phase + PHASE_W'(1);
        if (symbol_end) begin
          prev_bit <= lfsr[0];
          lfsr <= (lfsr >> 1) ^ (lfsr[0] ? pre_poly : '0);
        end
      end
    end
  end

endmodule
