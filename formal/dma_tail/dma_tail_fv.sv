// The DMA never passes the host's tail: every record it takes fits in front
// of the tail, and every burst lands between the head and the tail. The slave
// may answer a burst as soon as its AW has gone, which covers every legal
// slave and moves the head early, so that the frame ring wraps and a record
// meets a tail ahead of the issue pointer within the bound.
module dma_tail_fv
  import bdg_pkg::*;
#(
    parameter int ADDR_W = 16,
    parameter int MAX_REC_BEATS = 3,
    parameter int FRAME_BASE = 'h0FE0,
    parameter int FRAME_BYTES = 64,
    parameter int STATUS_BASE = 'h2000,
    parameter int STATUS_BYTES = 48
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           rx_rst_n,
    input logic                                           src_offer,
    input bdg_ring_e                                      src_ring,
    input logic      [REC_BEATS_W-1:0]                    src_beats,
    input logic                                           enable,
    input logic      [            1:0][              3:0] base_low,
    input logic      [            1:0][RING_OFFSET_W-1:0] tail,
    input logic                                           reset_req,
    input logic                                           awready,
    input logic                                           wready,
    input logic                                           bvalid,
    input logic      [            1:0]                    bresp
);

  localparam int OFFSET_W = RING_OFFSET_W;
  localparam logic [OFFSET_W-1:0] SLOT_BYTES = OFFSET_W'(16);

  logic started;
  logic [1:0][ADDR_W-1:0] ring_base;
  logic [1:0][OFFSET_W-1:0] size;
  logic [1:0][OFFSET_W-1:0] tail_offset;
  logic [1:0][OFFSET_W-1:0] head;
  logic [ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic awvalid;
  logic wlast;
  logic wvalid;
  logic bready;

  dma_env_fv #(
      .ADDR_W       (ADDR_W),
      .MAX_REC_BEATS(MAX_REC_BEATS),
      .FRAME_BASE   (FRAME_BASE),
      .FRAME_BYTES  (FRAME_BYTES),
      .STATUS_BASE  (STATUS_BASE),
      .STATUS_BYTES (STATUS_BYTES),
      .B_AFTER_W    (1'b0)
  ) u_env (
      .clk        (clk),
      .rst_n      (rst_n),
      .rx_rst_n   (rx_rst_n),
      .src_offer  (src_offer),
      .src_ring   (src_ring),
      .src_beats  (src_beats),
      .enable     (enable),
      .base_low   (base_low),
      .tail       (tail),
      .reset_req  (reset_req),
      .awready    (awready),
      .wready     (wready),
      .bvalid     (bvalid),
      .bresp      (bresp),
      .started    (started),
      .ring_base  (ring_base),
      .size       (size),
      .tail_offset(tail_offset),
      .head       (head),
      .awaddr     (awaddr),
      .awlen      (awlen),
      .awvalid    (awvalid),
      .wlast      (wlast),
      .wvalid     (wvalid),
      .bready     (bready)
  );

  function automatic logic [OFFSET_W:0] ring_dist(input logic [OFFSET_W-1:0] from,
                                                  input logic [OFFSET_W-1:0] to,
                                                  input logic [OFFSET_W-1:0] ring_size);
    if (to >= from) begin
      return {1'b0, to} - {1'b0, from};
    end
    return {1'b0, to} + {1'b0, ring_size} - {1'b0, from};
  endfunction

  // Record commit inside the issuer
  logic commit;
  bdg_ring_e commit_ring;
  logic [OFFSET_W-1:0] commit_bytes;
  logic [1:0][OFFSET_W-1:0] issue;
  logic [OFFSET_W:0] commit_free;

  assign commit = u_env.u_dma.u_issue.commit;
  assign commit_ring = u_env.u_dma.u_issue.ring;
  assign commit_bytes = u_env.u_dma.u_issue.bytes;
  assign issue = u_env.u_dma.u_issue.issue;
  assign commit_free = {1'b0, size[commit_ring] - SLOT_BYTES} - ring_dist(
      tail_offset[commit_ring], issue[commit_ring], size[commit_ring]
  );

  // Burst position seen at the AW port
  bdg_ring_e aw_ring;
  logic aw_in_ring0;
  logic aw_in_ring1;
  logic [OFFSET_W-1:0] aw_offset;
  logic [OFFSET_W:0] aw_bytes;
  logic [OFFSET_W:0] aw_from_tail;
  logic [OFFSET_W:0] unread;

  always_comb begin
    aw_in_ring0 = (awaddr >= ring_base[0])
        && ({1'b0, awaddr} < {1'b0, ring_base[0]} + (ADDR_W + 1)'(size[0]));
    aw_in_ring1 = (awaddr >= ring_base[1])
        && ({1'b0, awaddr} < {1'b0, ring_base[1]} + (ADDR_W + 1)'(size[1]));
    aw_ring = aw_in_ring1 ? RING_STATUS : RING_FRAME;
    aw_offset = OFFSET_W'(awaddr - ring_base[aw_ring]);
    aw_bytes = (OFFSET_W + 1)'({awlen, 4'b0000}) + (OFFSET_W + 1)'(16);
    aw_from_tail = ring_dist(tail_offset[aw_ring], aw_offset, size[aw_ring]);
    unread = ring_dist(tail_offset[aw_ring], head[aw_ring], size[aw_ring]);
  end

  // Helper invariants for the induction: the response queue holds record
  // ends in ring order between the head and the issue pointer
  localparam int QUEUE_DEPTH = 8;
  localparam int QUEUE_W = 1 + 1 + OFFSET_W + REC_BEATS_W + ADDR_W;
  localparam int END_LSB = REC_BEATS_W + ADDR_W;

  logic [QUEUE_W-1:0] queue_mem[QUEUE_DEPTH];
  logic [2:0] queue_rd;
  logic [2:0] queue_wr;
  logic [3:0] queue_count;
  logic [QUEUE_DEPTH-1:0] entry_valid;
  logic [QUEUE_DEPTH-1:0][2:0] entry_age;
  bdg_ring_e [QUEUE_DEPTH-1:0] entry_ring;
  logic [QUEUE_DEPTH-1:0][OFFSET_W-1:0] entry_end;
  logic [QUEUE_DEPTH-1:0][OFFSET_W:0] entry_dist;
  logic [1:0][OFFSET_W:0] pending;

  logic reserved;
  bdg_ring_e issue_ring;
  logic [OFFSET_W-1:0] start_offset_q;
  logic [OFFSET_W-1:0] end_offset_q;
  logic [1:0][OFFSET_W-1:0] issuer_tail_q;
  logic [1:0][OFFSET_W-1:0] issuer_size_q;
  logic [1:0][OFFSET_W-1:0] issuer_size_slot_q;
  logic [1:0][OFFSET_W-1:0] tail_prev;
  logic [1:0] age;

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      queue_mem[i] = u_env.u_dma.u_resp.u_queue.mem[i];
    end
  end

  assign queue_rd = u_env.u_dma.u_resp.u_queue.rd_ptr;
  assign queue_wr = u_env.u_dma.u_resp.u_queue.wr_ptr;
  assign queue_count = u_env.u_dma.u_resp.u_queue.count;
  assign reserved = u_env.u_dma.u_issue.reserved;
  assign issue_ring = u_env.u_dma.u_issue.ring;
  assign start_offset_q = u_env.u_dma.u_issue.start_offset_q;
  assign end_offset_q = u_env.u_dma.u_issue.end_offset_q;
  assign issuer_tail_q = u_env.u_dma.u_issue.tail_q;
  assign issuer_size_q = u_env.u_dma.u_issue.size_q;
  assign issuer_size_slot_q = u_env.u_dma.u_issue.size_slot_q;

  // Burst cursor of the record being issued
  logic [2:0] issue_state;
  logic [REC_BEATS_W-1:0] issue_beats;
  logic [REC_BEATS_W-1:0] record_left;
  logic [ADDR_W-1:0] cursor;
  logic [OFFSET_W-5:0] ring_left;
  logic [4:0] len_q;
  logic last_q;
  logic wrap_q;
  logic [OFFSET_W-1:0] issued_bytes;
  logic [OFFSET_W-1:0] cursor_offset;
  logic [OFFSET_W:0] cursor_sum;
  logic [1:0][ADDR_W-1:0] issuer_base_q;

  logic [4:0] issue_slot;
  logic [9:0] current_assigned;

  // Beats received for the records the issuer has not finished, and for
  // every record in the buffer
  logic partial;
  logic [9:0] beats_unissued;
  logic [9:0] beats_stored;

  assign partial = u_env.u_dma.in_record || u_env.u_dma.drop_pending;

  always_comb begin
    beats_unissued = '0;
    beats_stored   = '0;
    for (int m = 0; m < 16; m++) begin
      logic [9:0] received;
      received = (partial && u_env.u_dma.part_slot[3:0] == 4'(m)) ? u_env.u_dma.part_received
          : u_env.u_dma.meta_beats[m];
      if ({1'b0, 4'(4'(m) - u_env.u_dma.meta_issue[3:0])}
          < 5'(u_env.u_dma.meta_wr - u_env.u_dma.meta_issue))
      begin
        beats_unissued = beats_unissued + received;
      end
      if ({1'b0, 4'(4'(m) - u_env.u_dma.meta_free[3:0])} < u_env.u_dma.meta_count) begin
        beats_stored = beats_stored + received;
      end
    end
  end

  assign current_assigned = !reserved ? '0
      : 10'(issue_beats - record_left) + (u_env.u_dma.u_issue.awvalid ? 10'(len_q) : '0);

  assign issue_slot = u_env.u_dma.meta_issue - u_env.u_dma.meta_free;
  assign issue_state = u_env.u_dma.u_issue.state;
  assign issue_beats = u_env.u_dma.u_issue.beats;
  assign record_left = u_env.u_dma.u_issue.record_left;
  assign cursor = u_env.u_dma.u_issue.cursor;
  assign ring_left = u_env.u_dma.u_issue.ring_left;
  assign len_q = u_env.u_dma.u_issue.len_q;
  assign last_q = u_env.u_dma.u_issue.last_q;
  assign wrap_q = u_env.u_dma.u_issue.wrap_q;
  assign issuer_base_q = u_env.u_dma.u_issue.base_q;
  assign issued_bytes = OFFSET_W'({issue_beats - record_left, 4'b0000});
  assign cursor_sum = {1'b0, start_offset_q} + {1'b0, issued_bytes};
  assign cursor_offset = (cursor_sum >= {1'b0, size[issue_ring]})
      ? OFFSET_W'(cursor_sum - {1'b0, size[issue_ring]}) : OFFSET_W'(cursor_sum);

  logic started_q = 1'b0;
  logic started_qq = 1'b0;
  logic [1:0][OFFSET_W-1:0] tail_prev2;
  logic [1:0][OFFSET_W-1:0] tail_prev3;
  logic [1:0][OFFSET_W-1:0] head_prev;
  logic [2:0] since_reset;

  always_ff @(posedge clk) begin
    tail_prev2 <= tail_prev;
    tail_prev3 <= tail_prev2;
    head_prev  <= head;
    if (!rst_n) begin
      since_reset <= '0;
    end else if (since_reset != 3'd7) begin
      since_reset <= since_reset + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    tail_prev  <= tail_offset;
    started_q  <= started;
    started_qq <= started_q;
    if (!started) begin
      age <= '0;
    end else if (age != 2'd3) begin
      age <= age + 1'b1;
    end
  end

  // A burst that is not its record's last is followed in the queue by that
  // record's last burst, or belongs to the record still being issued
  logic [QUEUE_DEPTH-1:0] closed;
  logic [4:0] last_entries;

  // The k-th record end in the queue belongs to the k-th record after the
  // oldest one in the buffer, while no error has been seen
  logic [QUEUE_DEPTH-1:0][3:0] entry_record;

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      entry_record[i] = u_env.u_dma.meta_free[3:0];
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        if (entry_valid[j] && entry_age[j] < entry_age[i] && queue_mem[j][QUEUE_W-2]) begin
          entry_record[i] = entry_record[i] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    last_entries = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      last_entries = last_entries + 5'(entry_valid[i] && queue_mem[i][QUEUE_W-2]);
    end
  end

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      closed[i] = 1'b0;
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        if (entry_valid[j] && entry_age[j] > entry_age[i] && queue_mem[j][QUEUE_W-2]
            && entry_ring[j] == entry_ring[i] && entry_end[j] == entry_end[i]) begin
          closed[i] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      pending[r] = ring_dist(head[r], issue[r], size[r]);
    end
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      entry_age[i]   = 3'(i) - queue_rd;
      entry_valid[i] = {1'b0, entry_age[i]} < queue_count;
      entry_ring[i]  = bdg_ring_e'(queue_mem[i][QUEUE_W-1]);
      entry_end[i]   = queue_mem[i][END_LSB+:OFFSET_W];
      entry_dist[i]  = ring_dist(head[entry_ring[i]], entry_end[i], size[entry_ring[i]]);
    end
  end

  // The helpers only serve the induction, and they slow down the bounded run
`ifdef INDUCTION_HELPERS
  always_comb begin
    if (rst_n && started) begin
      assert (queue_count <= 4'(QUEUE_DEPTH));
      assert (queue_wr == queue_rd + 3'(queue_count));
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (entry_valid[i]) begin
          assert (entry_end[i] < size[entry_ring[i]] && entry_end[i][3:0] == 4'b0000);
          assert (entry_dist[i] != '0 && entry_dist[i] <= pending[entry_ring[i]]);
          if (queue_mem[i][QUEUE_W-2] && !u_env.u_dma.u_resp.error_seen) begin
            assert (queue_mem[i][ADDR_W+:REC_BEATS_W] == u_env.u_dma.meta_beats[entry_record[i]]);
            assert (entry_ring[i] == u_env.u_dma.meta_ring[entry_record[i]]);
          end
          if (!queue_mem[i][QUEUE_W-2]) begin
            assert (closed[i] || (reserved && entry_ring[i] == issue_ring
                                  && entry_end[i] == end_offset_q));
          end else if (reserved && entry_ring[i] == issue_ring) begin
            assert (entry_dist[i] <= ring_dist(head[issue_ring], start_offset_q, size[issue_ring]));
          end
          for (int j = 0; j < QUEUE_DEPTH; j++) begin
            if (entry_valid[j] && entry_ring[j] == entry_ring[i] && entry_age[j] > entry_age[i])
            begin
              assert (entry_dist[i] <= entry_dist[j]);
              if (queue_mem[i][QUEUE_W-2]) begin
                assert (entry_dist[i] != entry_dist[j]);
              end
            end
          end
        end
      end
      // Buffered records are whole and small
      for (int m = 0; m < 16; m++) begin
        if ({1'b0, 4'(4'(m) - u_env.u_dma.meta_free[3:0])} < u_env.u_dma.meta_count) begin
          assert (u_env.u_dma.meta_beats[m] != '0);
          assert (u_env.u_dma.meta_beats[m] <= REC_BEATS_W'(MAX_REC_BEATS));
        end
      end
      assert (u_env.u_dma.meta_count <= 5'd16);

      // The record source and the DMA agree on the record being received
      assert (u_env.in_record == u_env.u_dma.in_record);
      if (u_env.in_record) begin
        assert (u_env.record_beats == u_env.u_dma.part_beats);
        assert (u_env.record_taken == u_env.u_dma.part_received);
        assert (u_env.record_taken != '0 && u_env.record_taken < u_env.record_beats);
        assert (u_env.record_beats <= REC_BEATS_W'(MAX_REC_BEATS));
        assert (u_env.record_ring == u_env.u_dma.meta_ring[u_env.u_dma.part_slot[3:0]]);
        assert (u_env.record_beats == u_env.u_dma.meta_beats[u_env.u_dma.part_slot[3:0]]);
      end
      assert (issue_slot <= u_env.u_dma.meta_count);
      assert (last_entries <= issue_slot);
      if (!u_env.u_dma.u_resp.error_seen) begin
        assert (last_entries == issue_slot);
      end
      assert (current_assigned <= beats_unissued);
      assert (u_env.u_dma.avail + current_assigned == beats_unissued);
      assert (!(u_env.u_dma.in_record && u_env.u_dma.drop_pending));
      assert (u_env.u_dma.stored == beats_stored);
      if (u_env.u_dma.in_record || u_env.u_dma.drop_pending) begin
        assert (u_env.u_dma.part_slot + 1'b1 == u_env.u_dma.meta_wr);
        assert (5'(u_env.u_dma.part_slot - u_env.u_dma.meta_free) < u_env.u_dma.meta_count);
        assert (u_env.u_dma.part_received != '0);
        assert (u_env.u_dma.part_received < u_env.u_dma.part_beats);
        assert (u_env.u_dma.part_beats == u_env.u_dma.meta_beats[u_env.u_dma.part_slot[3:0]]);

        assert (issue_slot <= 5'(u_env.u_dma.part_slot - u_env.u_dma.meta_free));
      end
      if (issue_state != 3'd0) begin
        assert (issue_slot < u_env.u_dma.meta_count);
        assert (issue_beats == u_env.u_dma.meta_beats[u_env.u_dma.meta_issue[3:0]]);
        assert (issue_ring == u_env.u_dma.meta_ring[u_env.u_dma.meta_issue[3:0]]);
      end
      if (reserved) begin
        assert (commit_bytes != '0);
        assert (commit_bytes <= size[issue_ring] - SLOT_BYTES);
        assert (ring_dist(start_offset_q, end_offset_q, size[issue_ring]) == {1'b0, commit_bytes});
        assert (end_offset_q == issue[issue_ring]);
        assert (record_left != '0 && record_left <= issue_beats);
        assert (cursor == ring_base[issue_ring] + ADDR_W'(cursor_offset));
        assert ({ring_left, 4'b0000} == size[issue_ring] - cursor_offset);
        if (issue_state == 3'd5) begin
          assert (len_q != '0 && len_q <= 5'd16);
          assert (REC_BEATS_W'(len_q) <= record_left);
          assert ((OFFSET_W - 4)'(len_q) <= ring_left);
          assert (last_q == (REC_BEATS_W'(len_q) == record_left));
          assert (wrap_q == ((OFFSET_W - 4)'(len_q) == ring_left));
          assert ({1'b0, cursor[11:4]} + 9'(len_q) <= 9'd256);
        end
        if (u_env.u_dma.u_issue.awvalid) begin
          assert (awaddr == cursor && awlen == 8'(len_q - 1'b1));
        end
        assert (start_offset_q < size[issue_ring] && start_offset_q[3:0] == 4'b0000);
        assert (ring_dist(
            head[issue_ring], start_offset_q, size[issue_ring]
        ) <= pending[issue_ring]);
      end
      if (u_env.u_dma.u_issue.awvalid) begin
        assert (u_env.u_dma.u_issue.state == 3'd5);
        assert (queue_count < 4'(QUEUE_DEPTH));
      end
      assert (u_env.u_dma.u_issue.state <= 3'd5);
      assert (!started_q || age != '0);
      assert (!started_qq || age > 2'd1);

      // Fit pipeline: computed from the issue pointer, which holds still from
      // FIT0 on, and from the tail two and three clocks back
      if (issue_state == 3'd2 || issue_state == 3'd3) begin
        assert (u_env.u_dma.u_issue.to_tail
                == {1'b0, tail_prev2[issue_ring]} - {1'b0, issue[issue_ring]});
        assert (u_env.u_dma.u_issue.end_raw == {1'b0, issue[issue_ring]} + {1'b0, commit_bytes});
        assert (u_env.u_dma.u_issue.start_offset == issue[issue_ring]);
        assert (u_env.u_dma.u_issue.to_ring_end
                == size[issue_ring][OFFSET_W-1:4] - issue[issue_ring][OFFSET_W-1:4]);
        assert (u_env.u_dma.u_issue.start_addr
                == ring_base[issue_ring] + ADDR_W'(issue[issue_ring]));
        assert (u_env.u_dma.u_issue.tail_ahead == (tail_prev2[issue_ring] > issue[issue_ring]));
        assert (u_env.u_dma.u_issue.ring_size == size[issue_ring]);
        assert (u_env.u_dma.u_issue.ring_size_slot == size[issue_ring] - SLOT_BYTES);
      end
      if (issue_state == 3'd3) begin
        if (tail_prev3[issue_ring] > issue[issue_ring]) begin
          assert (u_env.u_dma.u_issue.free_space == {1'b0, tail_prev3[issue_ring]}
                  - {1'b0, issue[issue_ring]} - {1'b0, SLOT_BYTES});
        end else begin
          assert (u_env.u_dma.u_issue.free_space == {1'b0, tail_prev3[issue_ring]}
                  - {1'b0, issue[issue_ring]} + {1'b0, size[issue_ring] - SLOT_BYTES});
        end
        assert (u_env.u_dma.u_issue.end_wrapped
                == {1'b0, issue[issue_ring]} + {1'b0, commit_bytes} - {1'b0, size[issue_ring]});
      end
      if (issue_state != 3'd0) begin
        assert (since_reset > 3'd1);
      end
      if (issue_state == 3'd3) begin
        assert (since_reset > 3'd3);
      end

      // The tail of a few clocks back, the tail and the head lie in that order
      for (int r = 0; r < 2; r++) begin
        assert (tail_prev[r] < size[r]);
        if (started_q) begin
          assert (tail_prev2[r] < size[r]);
        end
        if (started_qq) begin
          assert (tail_prev3[r] < size[r]);
        end
        if (since_reset > 3'd1) begin
          assert (ring_dist(tail_prev[r], tail_offset[r], size[r]) + ring_dist(
                  tail_offset[r], head[r], size[r]) == ring_dist(tail_prev[r], head[r], size[r]));
        end
        if (since_reset > 3'd2) begin
          assert (ring_dist(tail_prev2[r], tail_offset[r], size[r]) + ring_dist(
                  tail_offset[r], head[r], size[r]) == ring_dist(tail_prev2[r], head[r], size[r]));
        end
        if (since_reset > 3'd3) begin
          assert (ring_dist(tail_prev3[r], tail_offset[r], size[r]) + ring_dist(
                  tail_offset[r], head[r], size[r]) == ring_dist(tail_prev3[r], head[r], size[r]));
        end
      end
      if (age != '0) begin
        assert (issuer_base_q == ring_base);
        assert (issuer_tail_q == tail_prev);
        assert (issuer_size_q == size);
      end
      if (age > 2'd1) begin
        for (int r = 0; r < 2; r++) begin
          assert (issuer_size_slot_q[r] == size[r] - SLOT_BYTES);
        end
      end
    end
  end
`endif

  always_comb begin
    if (rst_n) begin
      // A record is taken only when it fits whole in front of the tail
      if (commit) begin
        assert (!commit_free[OFFSET_W] && {1'b0, commit_bytes} <= commit_free);
      end

      // Pointers stay inside their rings, and the head never passes the issue pointer
      for (int r = 0; r < 2; r++) begin
        assert (issue[r] < size[r] && issue[r][3:0] == 4'b0000);
        assert (head[r] < size[r] && head[r][3:0] == 4'b0000);
        assert (ring_dist(
            tail_offset[r], head[r], size[r]
        ) <= ring_dist(
            tail_offset[r], issue[r], size[r]
        ));
      end

      // Every burst lies in one ring, past the unread bytes and short of the tail slot
      if (awvalid) begin
        assert (aw_in_ring0 || aw_in_ring1);
        assert ({1'b0, aw_offset} + aw_bytes <= {1'b0, size[aw_ring]});
        assert (aw_from_tail >= unread);
        assert (aw_from_tail + aw_bytes <= {1'b0, size[aw_ring] - SLOT_BYTES});
      end
    end
  end

  // Reachability: a record that waits for the tail, one that wraps round the
  // ring end, and a fit check with the tail ahead of the issue pointer
  always_comb begin
    if (rst_n) begin
      cover (issue_state == 3'd3 && !u_env.u_dma.u_issue.fits && tail_offset[RING_FRAME] != '0);
      cover (commit && u_env.u_dma.u_issue.end_offset < u_env.u_dma.u_issue.start_offset
             && u_env.u_dma.u_issue.end_offset != '0);
      cover (issue_state == 3'd2 && u_env.u_dma.u_issue.tail_ahead);
    end
  end

endmodule
