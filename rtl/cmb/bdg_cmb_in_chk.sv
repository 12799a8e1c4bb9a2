// Combiner input-side checker
module bdg_cmb_in_chk
  import bdg_pkg::*;
#(
    parameter int LINE_SAMPLES = 16384
) (
    input logic clk,
    input logic rx_rst_n,

    input logic a_ready,
    input logic b_ready,
    input logic a_beat,
    input logic b_beat,
    input logic [2*IQ_IN_W-1:0] a_data,
    input logic [2*IQ_IN_W-1:0] b_data,
    input logic [31:0] a_count,
    input logic [31:0] b_count,
    input logic fe_valid,
    input logic [CMB_DREF_W-1:0] delay,

    input logic                                s1_valid,
    input logic [         31:0]                s1_a_first,
    input logic [         31:0]                s1_b_first,
    input logic                                a_ok,
    input logic                                b_ok,
    input logic [2*IQ_IN_W-1:0]                a_tap,
    input logic                                a_served,
    input logic [          3:0][2*IQ_IN_W-1:0] b_taps,
    input logic [          3:0]                b_served,

    input logic a_pending,
    input logic b_pending,
    input logic aligned,
    input logic align_err,

    input logic a_ram_write,
    input logic b_ram_write,
    input logic [31:0] a_written_samples,
    input logic [31:0] b_written_samples,
    input logic [31:0] a_line_count,
    input logic [31:0] b_line_count
);

  localparam int LINE_W = $clog2(LINE_SAMPLES);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rx_rst_n);

  // Ports and pairs
  a_readies :
  assert property (a_ready == rx_rst_n && b_ready == rx_rst_n)
  else $error("cmb_in: a ready differs from the receive reset");
  a_pair_out :
  assert property (a_beat |-> ##CMB_LATENCY fe_valid)
  else $error("cmb_in: an A beat left no pair");
  a_pair_from_beat :
  assert property (fe_valid |-> $past(a_beat, CMB_LATENCY))
  else $error("cmb_in: a pair without its A beat");

  // A is read once per beat at its own index minus D, in order
  a_one_read :
  assert property (a_beat |=> s1_valid && s1_a_first == $past(a_count - 32'(delay)))
  else $error("cmb_in: A beat without its read at its index minus D");
  a_read_from_beat :
  assert property (s1_valid |-> $past(a_beat))
  else $error("cmb_in: A read without a beat");

  // Every read the specification calls available is served
  a_served_when_ok :
  assert property (a_ok |-> ##2 a_served)
  else $error("cmb_in: an available A sample was not served");
  b_served_when_ok :
  assert property (b_ok |-> ##2 (&b_served))
  else $error("cmb_in: available B samples were not served");

  // Served samples are the ones written at those indices
  logic [2*IQ_IN_W-1:0] shadow_a[LINE_SAMPLES];
  logic [2*IQ_IN_W-1:0] shadow_b[LINE_SAMPLES];

  always_ff @(posedge clk) begin
    if (a_beat) begin
      shadow_a[a_count[LINE_W-1:0]] <= a_data;
    end
    if (b_beat) begin
      shadow_b[b_count[LINE_W-1:0]] <= b_data;
    end
  end

  a_sample_exact :
  assert property (a_ok |-> ##2 a_tap == shadow_a[$past(s1_a_first[LINE_W-1:0], 2)])
  else $error("cmb_in: A read a sample other than the one written at its index");

  for (genvar tap = 0; tap < 4; tap++) begin : g_b_tap
    a_b_sample_exact :
    assert property (b_ok |-> ##2 b_taps[tap] == shadow_b[$past(
        s1_b_first[LINE_W-1:0]+LINE_W'(tap), 2
    )])
    else $error("cmb_in: B tap %0d read a sample other than the one written there", tap);
  end

  // The RAM is written before the history loses the word
  a_a_history :
  assert property (a_ram_write |-> a_line_count - a_written_samples <= 32)
  else $error("cmb_in: A word written after its history was overwritten");
  a_b_history :
  assert property (b_ram_write |-> b_line_count - b_written_samples <= 32)
  else $error("cmb_in: B word written after its history was overwritten");

  // Marks
  a_one_pending :
  assert property (!(a_pending && b_pending))
  else $error("cmb_in: marks pending on both ports");
  a_error_unaligns :
  assert property (align_err |-> !aligned)
  else $error("cmb_in: still aligned after an alignment error");

endmodule
