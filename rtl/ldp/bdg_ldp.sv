// Layered min-sum LDPC decoder. Tokens from the LLR unit are taken one at a
// time: START and END go straight on, and for each CW token the decoder owns
// the named bank, scans the code's table region, runs iterations until the
// stopping rule or the cap, releases the bank and passes the token on with
// the result. The code table RAM is also reached by software over code_wr.
module bdg_ldp
  import bdg_pkg::*;
  import bdg_ldp_pkg::*;
#(
    parameter int MAX_Z = 1024,
    parameter int MAX_ROWS = 24,
    parameter int MAX_COLS = 48,
    parameter int CODE_TABLE_DEPTH = 2048
) (
    input logic             clk,
    input logic             rst_n,
          bdg_tok_if.dst    in_tok,
          bdg_tok_if.src    out_tok,
          bdg_bank_if.owner bank,
          bdg_free_if.src   release_bank,
          bdg_mem_if.slave  code_wr,
          bdg_cfg_if.unit   cfg
);

  localparam int TABLE_ADDR_W = $clog2(CODE_TABLE_DEPTH);
  localparam int ITER_W = 6;

  typedef enum logic [2:0] {
    ST_IDLE    = 3'd0,
    ST_PASS    = 3'd1,
    ST_SCAN    = 3'd2,
    ST_START   = 3'd3,
    ST_ITER    = 3'd4,
    ST_RELEASE = 3'd5,
    ST_SEND    = 3'd6
  } state_e;

  state_e                           state;

  // Token held
  bdg_tok_kind_e                    tok_kind;
  bdg_desc_t                        tok_desc;
  bdg_cw_t                          tok_cw;
  logic          [      LIFT_W-1:0] lift_m;
  logic          [ CODE_ADDR_W-1:0] code_base;
  logic          [  CODE_LEN_W-1:0] code_len;

  // Codeword settings
  logic          [             3:0] norm;
  logic          [      ITER_W-1:0] iter_cap;
  logic          [      ITER_W-1:0] iter_count;
  logic                             first_iter;
  logic                             parity_ok;

  // Sequencer and core handshakes
  logic                             scan_start;
  logic                             scan_done;
  logic                             iter_start;
  logic                             iter_done;
  logic                             iter_ok;
  logic                             seq_busy;
  logic                             decoding;

  logic                             edge_valid;
  bdg_ldp_edge_t                    edge_head;
  logic                             edge_pop;

  // Code table RAM
  logic                             seq_rd_en;
  logic          [TABLE_ADDR_W-1:0] seq_rd_addr;
  logic                             table_rd_en;
  logic          [TABLE_ADDR_W-1:0] table_rd_addr;
  bdg_circ_t                        table_rd_data;
  logic                             sw_read;
  logic                             sw_write;

  // Token flow
  assign in_tok.ready = rst_n && (state == ST_IDLE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= ST_IDLE;
      tok_kind   <= TOK_START;
      tok_cw     <= '0;
      iter_count <= '0;
      first_iter <= 1'b1;
      parity_ok  <= 1'b0;
      norm       <= '0;
      iter_cap   <= ITER_W'(1);
      lift_m     <= '0;
      code_base  <= '0;
      code_len   <= '0;
    end else begin
      case (state)
        ST_IDLE: begin
          if (in_tok.valid) begin
            tok_kind <= in_tok.kind;
            tok_cw   <= in_tok.cw;
            if (in_tok.kind == TOK_CW) begin
              norm     <= cfg.cfg.norm;
              iter_cap <= (cfg.cfg.iter_cap == '0) ? ITER_W'(1) : cfg.cfg.iter_cap;
              state    <= ST_SCAN;
            end else begin
              if (in_tok.kind == TOK_START) begin
                lift_m    <= in_tok.desc.modcod.lift_m;
                code_base <= in_tok.desc.modcod.code_base;
                code_len  <= in_tok.desc.modcod.code_len;
              end
              state <= ST_PASS;
            end
          end
        end
        ST_PASS: begin
          if (out_tok.ready) begin
            state <= ST_IDLE;
          end
        end
        ST_SCAN: begin
          if (scan_done) begin
            iter_count <= '0;
            first_iter <= 1'b1;
            state      <= ST_START;
          end
        end
        ST_START: begin
          state <= ST_ITER;
        end
        ST_ITER: begin
          if (iter_done) begin
            iter_count <= iter_count + 1'b1;
            first_iter <= 1'b0;
            if (iter_ok || (iter_count + 1'b1 == iter_cap)) begin
              parity_ok <= iter_ok;
              state     <= ST_RELEASE;
            end else begin
              state <= ST_START;
            end
          end
        end
        ST_RELEASE: begin
          if (release_bank.ready) begin
            state <= ST_SEND;
          end
        end
        ST_SEND: begin
          if (out_tok.ready) begin
            state <= ST_IDLE;
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_IDLE && in_tok.valid) begin
      tok_desc <= in_tok.desc;
    end
  end

  assign scan_start = (state == ST_IDLE) && in_tok.valid && (in_tok.kind == TOK_CW);
  assign iter_start = (state == ST_START);
  assign decoding = (state == ST_SCAN) || (state == ST_START) || (state == ST_ITER);

  assign release_bank.valid = (state == ST_RELEASE);
  assign release_bank.bank = tok_cw.bank;

  always_comb begin
    out_tok.valid = (state == ST_PASS) || (state == ST_SEND);
    out_tok.kind  = tok_kind;
    out_tok.desc  = tok_desc;
    out_tok.cw    = tok_cw;
    if (state == ST_SEND) begin
      out_tok.cw.iterations = iter_count;
      out_tok.cw.parity_ok  = parity_ok;
    end
  end

  // Sequencer
  bdg_ldp_seq #(
      .MAX_ROWS        (MAX_ROWS),
      .CODE_TABLE_DEPTH(CODE_TABLE_DEPTH)
  ) u_seq (
      .clk          (clk),
      .rst_n        (rst_n),
      .scan_start   (scan_start),
      .lift_m       (lift_m),
      .code_base    (code_base),
      .code_len     (code_len),
      .scan_done    (scan_done),
      .iter_start   (iter_start),
      .busy         (seq_busy),
      .table_rd_en  (seq_rd_en),
      .table_rd_addr(seq_rd_addr),
      .table_rd_data(table_rd_data),
      .edge_valid   (edge_valid),
      .edge_head    (edge_head),
      .edge_pop     (edge_pop)
  );

  // First and second pass
  bdg_ldp_core #(
      .MAX_Z   (MAX_Z),
      .MAX_ROWS(MAX_ROWS),
      .MAX_COLS(MAX_COLS)
  ) u_core (
      .clk       (clk),
      .rst_n     (rst_n),
      .iter_start(iter_start),
      .first_iter(first_iter),
      .norm      (norm),
      .seq_busy  (seq_busy),
      .iter_done (iter_done),
      .iter_ok   (iter_ok),
      .edge_valid(edge_valid),
      .edge_head (edge_head),
      .edge_pop  (edge_pop),
      .bank      (bank)
  );

  // Code table: software writes any time, reads only between codewords
  assign sw_write          = code_wr.req_valid && code_wr.req_write;
  assign sw_read           = code_wr.req_valid && !code_wr.req_write && !decoding;
  assign code_wr.req_ready = rst_n && (code_wr.req_write || !decoding);

  assign table_rd_en       = decoding ? seq_rd_en : (rst_n && sw_read);
  assign table_rd_addr     = decoding ? seq_rd_addr : TABLE_ADDR_W'(code_wr.req_addr);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_wr.rsp_valid <= 1'b0;
    end else begin
      code_wr.rsp_valid <= sw_read;
    end
  end

  always_comb begin
    code_wr.rsp_rdata = '0;
    code_wr.rsp_rdata[$bits(bdg_circ_t)-1:0] = table_rd_data;
  end

  bdg_ram_1r1w #(
      .DEPTH(CODE_TABLE_DEPTH),
      .WIDTH($bits(bdg_circ_t))
  ) u_table (
      .clk    (clk),
      .rd_en  (table_rd_en),
      .rd_addr(table_rd_addr),
      .rd_data(table_rd_data),
      .wr_en  (rst_n && sw_write),
      .wr_addr(TABLE_ADDR_W'(code_wr.req_addr)),
      .wr_data(code_wr.req_wdata[$bits(bdg_circ_t)-1:0])
  );

endmodule
