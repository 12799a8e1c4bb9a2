// Edge sequencer of the decoder. At the start of a codeword it scans the
// code's table region once to learn where each layer starts and its degree.
// During an iteration it then walks layer, sub-block and edge, reading one
// circulant per clock, and turns each into a bank word address and a lane
// rotation for the issue stage, through a short FIFO.
module bdg_ldp_seq
  import bdg_pkg::*;
  import bdg_ldp_pkg::*;
#(
    parameter int MAX_ROWS = 24,
    parameter int CODE_TABLE_DEPTH = 2048
) (
    input logic clk,
    input logic rst_n,

    // Codeword set-up
    input  logic                   scan_start,
    input  logic [     LIFT_W-1:0] lift_m,
    // High bits go unused when reduced sizes give a shorter code table
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [CODE_ADDR_W-1:0] code_base,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [ CODE_LEN_W-1:0] code_len,
    output logic                   scan_done,

    // Iteration
    input  logic iter_start,
    output logic busy,

    // Code table read port
    output logic                                     table_rd_en,
    output logic      [$clog2(CODE_TABLE_DEPTH)-1:0] table_rd_addr,
    input  bdg_circ_t                                table_rd_data,

    // Edges to the issue stage
    output logic          edge_valid,
    output bdg_ldp_edge_t edge_head,
    input  logic          edge_pop
);

  localparam int TABLE_ADDR_W = $clog2(CODE_TABLE_DEPTH);
  localparam int FIFO_DEPTH = 4;
  localparam int FIFO_PTR_W = 2;
  localparam int LAYER_IDX_W = $clog2(MAX_ROWS);
  localparam int LAYER_SLOTS = 1 << LAYER_IDX_W;

  // Edge FIFO pointers wrap on their own
  if (FIFO_DEPTH != (1 << FIFO_PTR_W)) begin : g_fifo_depth_check
    $fatal(1, "bdg_ldp_seq: edge FIFO depth %0d is not 2**%0d", FIFO_DEPTH, FIFO_PTR_W);
  end

  typedef struct packed {
    logic [LAYER_W-1:0] layer;
    logic [SUB_W-1:0]   sub;
    logic [EDGE_W-1:0]  index;
    logic               first;
    logic               last;
  } fetch_tag_t;

  // Layer table
  logic          [ LAYER_SLOTS-1:0][TABLE_ADDR_W-1:0] layer_start;
  logic          [ LAYER_SLOTS-1:0][      EDGE_W-1:0] layer_degree;
  logic          [     LAYER_W-1:0]                   layer_count;

  // Scan
  logic                                               scan_active;
  logic          [TABLE_ADDR_W-1:0]                   scan_ptr;
  logic          [  CODE_LEN_W-1:0]                   scan_left;
  logic                                               scan_rd_valid;
  logic                                               scan_rd_last;
  logic          [TABLE_ADDR_W-1:0]                   scan_rd_addr;
  logic          [TABLE_ADDR_W-1:0]                   scan_layer_start;
  logic          [      EDGE_W-1:0]                   scan_degree;
  logic          [     LAYER_W-1:0]                   scan_layer;

  // Fetch
  logic                                               fetch_active;
  logic          [     LAYER_W-1:0]                   fetch_layer;
  logic          [       SUB_W-1:0]                   fetch_sub;
  logic          [      EDGE_W-1:0]                   fetch_index;
  logic          [TABLE_ADDR_W-1:0]                   fetch_ptr;
  logic          [      EDGE_W-1:0]                   cur_degree;
  logic                                               fetch_go;
  logic                                               fetch_rd_valid;
  fetch_tag_t                                         fetch_rd_tag;
  logic                                               last_edge;
  logic                                               last_sub;
  logic                                               last_layer;
  logic          [     LAYER_W-1:0]                   next_layer;

  // Address computation
  logic          [         SUB_W:0]                   word_sum;
  logic                                               word_carry;
  logic          [       SUB_W-1:0]                   word;
  logic          [ BANK_ADDR_W-1:0]                   col_base;
  bdg_ldp_edge_t                                      new_edge;

  // FIFO
  bdg_ldp_edge_t [  FIFO_DEPTH-1:0]                   fifo_mem;
  logic          [  FIFO_PTR_W-1:0]                   fifo_wr_ptr;
  logic          [  FIFO_PTR_W-1:0]                   fifo_rd_ptr;
  logic          [    FIFO_PTR_W:0]                   fifo_count;
  logic                                               fifo_push;
  logic                                               fifo_pop;

  // Scan of the table region
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_active   <= 1'b0;
      scan_ptr      <= '0;
      scan_left     <= '0;
      scan_rd_valid <= 1'b0;
      scan_rd_last  <= 1'b0;
      scan_rd_addr  <= '0;
      scan_done     <= 1'b0;
    end else begin
      scan_done     <= 1'b0;
      scan_rd_valid <= 1'b0;
      scan_rd_last  <= 1'b0;
      if (scan_start) begin
        scan_active <= (code_len != '0);
        scan_ptr    <= TABLE_ADDR_W'(code_base);
        scan_left   <= code_len;
        scan_done   <= (code_len == '0);
      end else if (scan_active) begin
        scan_rd_valid <= 1'b1;
        scan_rd_last  <= (scan_left == CODE_LEN_W'(1));
        scan_rd_addr  <= scan_ptr;
        scan_ptr      <= scan_ptr + 1'b1;
        scan_left     <= scan_left - 1'b1;
        if (scan_left == CODE_LEN_W'(1)) begin
          scan_active <= 1'b0;
        end
      end
      if (scan_rd_valid && scan_rd_last) begin
        scan_done <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_layer_start <= '0;
      scan_degree      <= '0;
      scan_layer       <= '0;
      layer_count      <= '0;
      layer_start      <= '0;
      layer_degree     <= '0;
    end else if (scan_start) begin
      scan_layer_start <= TABLE_ADDR_W'(code_base);
      scan_degree      <= '0;
      scan_layer       <= '0;
    end else if (scan_rd_valid) begin
      if (table_rd_data.layer_end || scan_rd_last) begin
        layer_start[LAYER_IDX_W'(scan_layer)]  <= scan_layer_start;
        layer_degree[LAYER_IDX_W'(scan_layer)] <= scan_degree + 1'b1;
        scan_layer_start                       <= scan_rd_addr + 1'b1;
        scan_degree                            <= '0;
        if (scan_layer != LAYER_W'(MAX_ROWS - 1)) begin
          scan_layer <= scan_layer + 1'b1;
        end
        if (scan_rd_last) begin
          layer_count <= scan_layer + 1'b1;
        end
      end else begin
        scan_degree <= scan_degree + 1'b1;
      end
    end
  end

  // Walk layers, sub-blocks and edges
  assign last_edge = (fetch_index == cur_degree - 1'b1);
  assign last_sub = (fetch_sub == SUB_W'(lift_m - 1'b1));
  assign last_layer = (fetch_layer == layer_count - 1'b1);
  assign next_layer = fetch_layer + 1'b1;
  assign fetch_go = fetch_active &&
      (fifo_count + (FIFO_PTR_W + 1)'(fetch_rd_valid) < (FIFO_PTR_W + 1)'(FIFO_DEPTH));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_active   <= 1'b0;
      fetch_layer    <= '0;
      fetch_sub      <= '0;
      fetch_index    <= '0;
      fetch_ptr      <= '0;
      cur_degree     <= '0;
      fetch_rd_valid <= 1'b0;
      fetch_rd_tag   <= '0;
    end else begin
      fetch_rd_valid <= fetch_go;
      if (iter_start) begin
        fetch_active <= 1'b1;
        fetch_layer  <= '0;
        fetch_sub    <= '0;
        fetch_index  <= '0;
        fetch_ptr    <= layer_start[0];
        cur_degree   <= layer_degree[0];
      end else if (fetch_go) begin
        fetch_rd_tag <= '{
            layer: fetch_layer,
            sub: fetch_sub,
            index: fetch_index,
            first: (fetch_index == '0),
            last: last_edge
        };
        if (!last_edge) begin
          fetch_index <= fetch_index + 1'b1;
          fetch_ptr   <= fetch_ptr + 1'b1;
        end else if (!last_sub) begin
          fetch_index <= '0;
          fetch_sub   <= fetch_sub + 1'b1;
          fetch_ptr   <= layer_start[LAYER_IDX_W'(fetch_layer)];
        end else if (!last_layer) begin
          fetch_index <= '0;
          fetch_sub   <= '0;
          fetch_layer <= next_layer;
          fetch_ptr   <= layer_start[LAYER_IDX_W'(next_layer)];
          cur_degree  <= layer_degree[LAYER_IDX_W'(next_layer)];
        end else begin
          fetch_active <= 1'b0;
        end
      end
    end
  end

  // Table read port, shared by scan and fetch, which never overlap
  assign table_rd_en   = scan_active || fetch_go;
  assign table_rd_addr = scan_active ? scan_ptr : fetch_ptr;

  // Word (b + s mod m) mod m and rotation s div m + carry
  assign word_sum      = {1'b0, fetch_rd_tag.sub} + {1'b0, table_rd_data.shift_mod};
  assign word_carry    = (word_sum >= (SUB_W + 1)'(lift_m));
  assign word          = word_carry ? SUB_W'(word_sum - (SUB_W + 1)'(lift_m)) : SUB_W'(word_sum);
  assign col_base      = BANK_ADDR_W'(table_rd_data.col) * BANK_ADDR_W'(lift_m);

  always_comb begin
    new_edge.addr  = col_base + BANK_ADDR_W'(word);
    new_edge.rot   = table_rd_data.shift_div + ROT_W'(word_carry);
    new_edge.index = fetch_rd_tag.index;
    new_edge.first = fetch_rd_tag.first;
    new_edge.last  = fetch_rd_tag.last;
    new_edge.layer = fetch_rd_tag.layer;
    new_edge.sub   = fetch_rd_tag.sub;
  end

  // Edge FIFO
  assign fifo_push  = fetch_rd_valid;
  assign fifo_pop   = edge_pop;
  assign edge_valid = (fifo_count != '0);
  assign edge_head  = fifo_mem[fifo_rd_ptr];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_wr_ptr <= '0;
      fifo_rd_ptr <= '0;
      fifo_count  <= '0;
    end else begin
      if (fifo_push) begin
        fifo_wr_ptr <= fifo_wr_ptr + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_ptr <= fifo_rd_ptr + 1'b1;
      end
      fifo_count <= fifo_count + (FIFO_PTR_W + 1)'(fifo_push) - (FIFO_PTR_W + 1)'(fifo_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_push) begin
      fifo_mem[fifo_wr_ptr] <= new_edge;
    end
  end

  assign busy = fetch_active || fetch_rd_valid || (fifo_count != '0);

endmodule
