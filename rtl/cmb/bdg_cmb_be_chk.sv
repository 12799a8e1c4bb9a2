// Combiner back-end checker
module bdg_cmb_be_chk
  import bdg_pkg::*;
#(
    parameter int LATENCY = 3
) (
    input logic            clk,
    input logic            rst_n,
    input logic            win_a_valid,
    input logic            win_b_valid,
    input logic            win_a_in_win,
    input logic            win_a_eow,
    input bdg_sample_t     win_a_sample,
    input bdg_sample_t     win_b_sample,
    input logic            win_valid,
    input logic            win_in_win,
    input logic            win_eow,
    input bdg_sample_t     win_sample,
    input bdg_cmb_source_e select,
    input logic            sub_valid,
    input logic            sub_busy,
    input logic            window_end,
    input logic            rec_valid,
    input logic            update
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Inputs
  a_lockstep :
  assert property (win_a_valid == win_b_valid)
  else $error("cmb_be: front-end outputs out of lockstep");

  // Link through the back end
  a_valid_latency :
  assert property (##LATENCY win_valid == $past(win_a_valid, LATENCY))
  else $error("cmb_be: valid not delayed by the fixed latency");
  a_tags_latency :
  assert property (##LATENCY win_in_win == $past(
      win_a_in_win, LATENCY
  ) && win_eow == $past(
      win_a_eow, LATENCY
  ))
  else $error("cmb_be: window tags not delayed by the fixed latency");
  a_source_a :
  assert property (select == CMB_SOURCE_A |-> ##(LATENCY-1) win_sample == $past(
      win_a_sample, LATENCY
  ))
  else $error("cmb_be: source A sample changed");
  a_source_b :
  assert property (select == CMB_SOURCE_B |-> ##(LATENCY-1) win_sample == $past(
      win_b_sample, LATENCY
  ))
  else $error("cmb_be: source B sample changed");

  // Stages keep up
  a_sub_in_time :
  assert property (sub_valid |-> !sub_busy)
  else $error("cmb_be: sub-block arrived while the previous one was in work");

  // One record per window end
  a_record :
  assert property (rec_valid == $past(window_end))
  else $error("cmb_be: record push without a window end");
  a_update_pulse :
  assert property (update |=> !update)
  else $error("cmb_be: loop update longer than one clock");

endmodule
