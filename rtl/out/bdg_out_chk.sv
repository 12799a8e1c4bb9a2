// Output unit checker
module bdg_out_chk
  import bdg_pkg::*;
#(
    parameter int FIFO_DEPTH = 4,
    parameter int CMB_DEPTH  = 32
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    tok_valid,
    input logic                                    tok_ready,
    input bdg_tok_kind_e                           tok_kind,
    input bdg_cw_t                                 tok_cw,
    input logic                                    rd_en,
    input logic                                    release_valid,
    input logic                                    release_ready,
    input logic          [          BANK_ID_W-1:0] release_bank,
    input logic                                    rec_valid,
    input logic                                    rec_ready,
    input logic          [         AXI_DATA_W-1:0] rec_data,
    input bdg_ring_e                               rec_ring,
    input logic                                    rec_first,
    input logic                                    rec_last,
    input logic          [        REC_BEATS_W-1:0] rec_beats,
    input logic          [   $clog2(FIFO_DEPTH):0] fifo_count,
    input logic          [   $clog2(FIFO_DEPTH):0] committed,
    input logic                                    fifo_push,
    input logic                                    report_push,
    input logic          [$clog2(CMB_DEPTH+1)-1:0] report_stored,
    input logic                                    report_valid,
    input logic                                    report_pop,
    input logic          [         BURST_ID_W-1:0] report_burst_id,
    input logic          [         BURST_ID_W-1:0] status_burst_id
);

  localparam int COUNT_W = $clog2(FIFO_DEPTH) + 1;
  localparam int REPORT_COUNT_W = $clog2(CMB_DEPTH + 1);

  // Windows closed and not yet reported: 8 in the capture ring, two bursts in
  // each unit from the timing loop to the output unit
  localparam int REPORT_BOUND = 20;

  logic owner;
  logic [BANK_ID_W-1:0] owned_bank;
  logic [REC_BEATS_W-1:0] beat_count;
  logic [REC_BEATS_W-1:0] record_beats;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner <= 1'b0;
      owned_bank <= '0;
      beat_count <= '0;
      record_beats <= '0;
    end else begin
      if (tok_valid && tok_ready && tok_kind == TOK_CW) begin
        owner <= 1'b1;
        owned_bank <= tok_cw.bank;
      end else if (release_valid && release_ready) begin
        owner <= 1'b0;
      end
      if (rec_valid && rec_ready) begin
        beat_count <= rec_last ? '0 : beat_count + 1'b1;
        if (rec_first) begin
          record_beats <= rec_beats;
        end
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Token link from the decoder
  tok_held :
  assert property (tok_valid && !tok_ready |=> tok_valid && $stable(tok_kind) && $stable(tok_cw));
  tok_ready_reset :
  assert property (disable iff (1'b0) !rst_n |-> !tok_ready && !rec_valid && !release_valid);

  // Burst sizes settle through four registers after START with no valid flag,
  // so the first codeword must wait that long
  sizes_settled :
  assert property (tok_valid && tok_ready && tok_kind == TOK_START |=>
      !(tok_valid && tok_ready && tok_kind == TOK_CW) [* 3]);

  // Bank port used only while owned, released bank is the owned one
  read_owned :
  assert property (rd_en |-> owner);
  release_owned :
  assert property (release_valid |-> owner && release_bank == owned_bank);
  release_held :
  assert property (release_valid && !release_ready |=> release_valid && $stable(release_bank));

  // Record stream
  rec_held :
  assert property (rec_valid && !rec_ready |=> rec_valid && $stable(
      rec_data
  ) && $stable(
      rec_ring
  ) && $stable(
      rec_first
  ) && $stable(
      rec_last
  ) && $stable(
      rec_beats
  ));
  rec_first_flag :
  assert property (rec_valid |-> rec_first == (beat_count == '0));
  rec_last_flag :
  assert property (rec_valid && !rec_first |-> rec_last == (beat_count == record_beats - 1'b1)
                   && rec_beats == record_beats);
  rec_single :
  assert property (rec_valid && rec_first |-> rec_last == (rec_beats == REC_BEATS_W'(1)));
  rec_status_size :
  assert property (rec_valid && rec_ring == RING_STATUS |->
      rec_beats == REC_BEATS_W'(4) || rec_beats == REC_BEATS_W'(5));

  // Record FIFO
  fifo_bound :
  assert property (committed <= COUNT_W'(FIFO_DEPTH) && fifo_count <= committed);
  fifo_no_overflow :
  assert property (fifo_push |-> fifo_count < COUNT_W'(FIFO_DEPTH) || (rec_valid && rec_ready));

  // Combiner reports: the queue stays within its bound and pops in burst order
  report_no_overflow :
  assert property (report_push |-> report_stored < REPORT_COUNT_W'(CMB_DEPTH));
  report_bound :
  assert property (int'(report_stored) + int'(report_valid) <= REPORT_BOUND);
  report_pop_valid :
  assert property (report_pop |-> report_valid);
  report_in_order :
  assert property (report_pop |-> report_burst_id == status_burst_id);

endmodule
