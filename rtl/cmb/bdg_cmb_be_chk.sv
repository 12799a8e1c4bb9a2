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

  // Link through the back end, checked once the whole latency lies out of
  // reset, against copies of the inputs delayed here
  logic [LATENCY:0] running;
  logic [LATENCY-1:0] valid_delay;
  logic [LATENCY-1:0] in_win_delay;
  logic [LATENCY-1:0] eow_delay;
  bdg_sample_t a_delay[LATENCY];
  bdg_sample_t b_delay[LATENCY];
  bdg_cmb_source_e select_delay[LATENCY-1];

  always_ff @(posedge clk) begin
    running <= {running[LATENCY-1:0], rst_n};
    valid_delay <= {valid_delay[LATENCY-2:0], win_a_valid};
    in_win_delay <= {in_win_delay[LATENCY-2:0], win_a_in_win};
    eow_delay <= {eow_delay[LATENCY-2:0], win_a_eow};
    a_delay[0] <= win_a_sample;
    b_delay[0] <= win_b_sample;
    select_delay[0] <= select;
    for (int stage = 1; stage < LATENCY; stage++) begin
      a_delay[stage] <= a_delay[stage-1];
      b_delay[stage] <= b_delay[stage-1];
    end
    for (int stage = 1; stage < LATENCY - 1; stage++) begin
      select_delay[stage] <= select_delay[stage-1];
    end
  end

  logic link_checked;
  logic sample_checked;
  assign link_checked   = &running;
  assign sample_checked = link_checked && valid_delay[LATENCY-1];

  a_valid_latency :
  assert property (link_checked |-> win_valid == valid_delay[LATENCY-1])
  else $error("cmb_be: valid not delayed by the fixed latency");
  a_tags_latency :
  assert property (link_checked |-> win_in_win == in_win_delay[LATENCY-1]
                   && win_eow == eow_delay[LATENCY-1])
  else $error("cmb_be: window tags not delayed by the fixed latency");
  a_source_a :
  assert property (sample_checked && select_delay[LATENCY-2] == CMB_SOURCE_A
                   |-> win_sample == a_delay[LATENCY-1])
  else $error("cmb_be: source A sample changed");
  a_source_b :
  assert property (sample_checked && select_delay[LATENCY-2] == CMB_SOURCE_B
                   |-> win_sample == b_delay[LATENCY-1])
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
