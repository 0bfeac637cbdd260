// =============================================================================
// orm_formal_bcjr_dispatch.sv : segment ownership and order proof
// =============================================================================

module orm_formal_bcjr_dispatch
  import orm_pkg::*;
  import orm_bcjr_pkg::*;
#(
    parameter int RUN_DELAY = RUN_LAST
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic i_pre
);

  localparam int SEQ_W = 4;
  localparam int AGE_W = $clog2(RUN_DELAY + 2);

  // ===========================================================================
  // Segment source
  // ===========================================================================

  // Segments arrive whole, in order, with bubbles and preamble beats only
  // between them. Each carries its sequence number to the engine.
  logic                       reset_seen_r = 1'b0;
  logic [         BEAT_W-1:0] beat_r;
  logic [          SEQ_W-1:0] in_seq_r;
  logic                       seg_beat;
  logic                       first;
  logic                       last;
  logic [ENGINES_PER_DIM-1:0] free;
  logic [ENGINES_PER_DIM-1:0] wr_valid;
  logic [       ENGINE_W-1:0] engine;
  logic                       drop;

  assign seg_beat = i_valid && !i_pre;
  assign first    = (beat_r == '0);
  assign last     = (beat_r == BEAT_W'(SEG_BEATS - 1));

  always_ff @(posedge i_clk) begin
    reset_seen_r <= reset_seen_r || !i_rst_n;
    if (!i_rst_n) begin
      beat_r   <= '0;
      in_seq_r <= '0;
    end else if (seg_beat) begin
      beat_r <= last ? '0 : beat_r + 1'b1;
      if (last) begin
        in_seq_r <= in_seq_r + 1'b1;
      end
    end
  end

  always_comb begin
    if (!reset_seen_r) begin
      assume (!i_rst_n);
    end
    if (!first) begin
      assume (!(i_valid && i_pre));
    end
  end

  orm_bcjr_dispatch u_dispatch (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (i_valid),
      .i_pre       (i_pre),
      .i_first     (first),
      .i_last      (last),
      .i_beat      (beat_r),
      .i_free      (free),
      .o_wr_valid  (wr_valid),
      .o_capture   (),
      .o_load_start(),
      .o_engine    (engine),
      .o_drop      (drop),
      .o_drop_count()
  );

  // ===========================================================================
  // Engines as a fixed delay
  // ===========================================================================

  // An engine takes one segment, pulses done RUN_DELAY clocks after its last
  // beat and is free again from then on. Its output buffer keeps the number
  // of the finished segment for the collector.
  logic     [ENGINES_PER_DIM-1:0]            busy_r;
  logic     [ENGINES_PER_DIM-1:0]            running_r;
  logic     [ENGINES_PER_DIM-1:0][AGE_W-1:0] age_r;
  logic     [ENGINES_PER_DIM-1:0][SEQ_W-1:0] seq_r;
  logic     [ENGINES_PER_DIM-1:0][SEQ_W-1:0] done_seq_r;
  logic     [ENGINES_PER_DIM-1:0]            done;
  logic     [ENGINES_PER_DIM-1:0]            rd_valid;
  logic     [         BEAT_W-1:0]            rd_beat;
  orm_tag_t [ENGINES_PER_DIM-1:0]            rd_tag;
  logic                                      out_valid;
  orm_tag_t                                  out_tag;

  always_comb begin
    for (int k = 0; k < ENGINES_PER_DIM; k++) begin
      free[k]         = !busy_r[k];
      done[k]         = running_r[k] && (age_r[k] == AGE_W'(RUN_DELAY));
      rd_tag[k]       = '0;
      rd_tag[k].first = (rd_beat == '0);
      rd_tag[k].last  = (rd_beat == BEAT_W'(SEG_BEATS - 1));
      rd_tag[k].beat  = rd_beat;
      rd_tag[k].seg   = SEG_IDX_W'(done_seq_r[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r    <= '0;
      running_r <= '0;
      age_r     <= '0;
    end else begin
      for (int k = 0; k < ENGINES_PER_DIM; k++) begin
        if (wr_valid[k] && first) begin
          busy_r[k] <= 1'b1;
          seq_r[k]  <= in_seq_r;
        end
        if (wr_valid[k] && last) begin
          running_r[k] <= 1'b1;
          age_r[k]     <= '0;
        end else if (done[k]) begin
          busy_r[k]     <= 1'b0;
          running_r[k]  <= 1'b0;
          done_seq_r[k] <= seq_r[k];
        end else if (running_r[k]) begin
          age_r[k] <= age_r[k] + 1'b1;
        end
      end
    end
  end

  orm_bcjr_collect u_collect (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_done    (done),
      .i_symm    ('0),
      .i_tag     (rd_tag),
      .o_rd_valid(rd_valid),
      .o_rd_beat (rd_beat),
      .o_valid   (out_valid),
      .o_tag     (out_tag),
      .o_symm    ()
  );

  // ===========================================================================
  // Delivery bookkeeping
  // ===========================================================================

  logic [ENGINE_W-1:0] seg_engine_r;
  logic [   SEQ_W-1:0] out_seq_r;
  logic                out_first;
  logic [ENGINE_W-1:0] done_engine_r;
  logic                done_r;

  assign out_first = out_valid && out_tag.first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_seq_r <= '0;
      done_r    <= 1'b0;
    end else begin
      if (seg_beat && first) begin
        seg_engine_r <= engine;
      end
      if (out_first) begin
        out_seq_r <= out_seq_r + 1'b1;
      end
      done_r <= |done;
      for (int k = 0; k < ENGINES_PER_DIM; k++) begin
        if (done[k]) begin
          done_engine_r <= ENGINE_W'(k);
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (reset_seen_r && i_rst_n) begin
      assert (!drop);
      assert ((wr_valid & (wr_valid - 1'b1)) == '0);
      assert (seg_beat == (wr_valid != '0));
      if (seg_beat && first) begin
        assert (free[engine]);
      end
      if (seg_beat && !first) begin
        assert (engine == seg_engine_r);
      end

      // Read-out starts on the clock after done and is never cut short, so
      // a segment leaves RUN_DELAY + 3 clocks after its last beat.
      if (done_r) begin
        assert (u_collect.active_r && rd_beat == '0 && rd_valid[done_engine_r]);
      end
      if (done != '0) begin
        assert (!u_collect.active_r || rd_beat == BEAT_W'(SEG_BEATS - 1));
      end
      if (out_first) begin
        assert (SEQ_W'(out_tag.seg) == out_seq_r);
      end
    end
  end

  // ===========================================================================
  // Invariants
  // ===========================================================================

  // Engines are ranked by the number of segments dispatched after theirs.
  // Ages then fall with rank by at least one segment of beats, which is what
  // keeps each engine free before its turn comes round again.
  logic [ENGINE_W-1:0] latest;
  int                  rank          [ENGINES_PER_DIM];
  int                  running_count;
  logic [   SEQ_W-1:0] latest_seq;

  always_comb begin
    latest = (u_dispatch.next_r == '0) ? ENGINE_W'(ENGINES_PER_DIM - 1) : u_dispatch.next_r - 1'b1;
    running_count = 0;
    for (int k = 0; k < ENGINES_PER_DIM; k++) begin
      rank[k] = (int'(latest) >= k) ? int'(latest) - k : int'(latest) - k + ENGINES_PER_DIM;
      running_count += int'(running_r[k]);
    end
    latest_seq = in_seq_r - SEQ_W'(first);
  end

  always_comb begin
    if (reset_seen_r && i_rst_n) begin
      assert (u_dispatch.next_r < ENGINE_W'(ENGINES_PER_DIM));
      assert (u_dispatch.engine_r < ENGINE_W'(ENGINES_PER_DIM));
      assert (u_collect.engine_r < ENGINE_W'(ENGINES_PER_DIM));
      assert (beat_r < BEAT_W'(SEG_BEATS));
      assert (rd_beat <= BEAT_W'(SEG_BEATS));
      if (u_collect.active_r) begin
        assert (rd_beat < BEAT_W'(SEG_BEATS));
      end
      if (out_valid) begin
        assert (out_tag.first == (out_tag.beat == '0));
      end
      if (!first) begin
        assert (busy_r[latest] && !running_r[latest]);
        assert (seg_engine_r == latest && u_dispatch.engine_r == latest && !u_dispatch.dropped_r);
      end
      assert (in_seq_r - out_seq_r == SEQ_W'(running_count
          + int'(u_collect.active_r && rd_beat == '0) + int'(out_first)));
      if (u_collect.active_r && rd_beat == '0) begin
        assert (done_seq_r[u_collect.engine_r] == out_seq_r);
      end
      if (out_valid && !out_tag.first) begin
        assert (SEQ_W'(out_tag.seg) == out_seq_r - 1'b1);
      end
      if (u_collect.active_r && rd_beat != '0) begin
        assert (done_seq_r[u_collect.engine_r] == out_seq_r - SEQ_W'(!out_first));
        assert (out_valid && out_tag.beat == rd_beat - 1'b1);
      end
      for (int k = 0; k < ENGINES_PER_DIM; k++) begin
        if (busy_r[k] && !running_r[k]) begin
          assert (k == int'(latest) && !first);
        end
        if (busy_r[k]) begin
          assert (seq_r[k] == latest_seq - SEQ_W'(rank[k]));
        end
        if (running_r[k]) begin
          assert (busy_r[k]);
          assert (age_r[k] < AGE_W'(RUN_DELAY + 1));
          if (rank[k] > 0) begin
            assert (int'(age_r[k]) >=
                    SEG_BEATS * (rank[k] - 1) + (first ? SEG_BEATS : int'(beat_r)));
          end
          if (rank[k] > (first ? 0 : 1)) begin
            assert (running_r[(k+1)%ENGINES_PER_DIM]);
          end
          if (u_collect.active_r) begin
            assert (int'(age_r[k]) <= RUN_DELAY - SEG_BEATS + int'(rd_beat) + 1);
          end
          for (int m = 0; m < ENGINES_PER_DIM; m++) begin
            if (running_r[m] && rank[k] > rank[m]) begin
              assert (int'(age_r[k]) >= int'(age_r[m]) + SEG_BEATS * (rank[k] - rank[m]));
            end
          end
        end
      end
    end
  end

endmodule
