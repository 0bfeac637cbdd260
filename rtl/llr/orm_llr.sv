// =============================================================================
// orm_llr.sv : bit LLRs, pilot removal and segment output FIFO
// =============================================================================

module orm_llr
  import orm_pkg::*;
  import orm_llr_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  orm_cfg_t                        i_cfg,
    input  logic                            i_valid,
    input  orm_tag_t                        i_tag,
    input  orm_symm_vec_t [    NUM_DIM-1:0] i_symm,
    input  logic                            i_eng_drop,
    output logic                            o_axis_tvalid,
    input  logic                            i_axis_tready,
    output logic          [AXIS_DATA_W-1:0] o_axis_tdata,
    output logic          [AXIS_KEEP_W-1:0] o_axis_tkeep,
    output logic                            o_axis_tlast,
    output logic          [     USER_W-1:0] o_axis_tuser,
    output logic                            o_drop
);

  // only llr_scale and a few tag fields are read here
  logic unused_inputs;
  assign unused_inputs = ^{i_cfg, i_tag};

  // ===========================================================================
  // Scale banks
  // ===========================================================================

  logic                         epoch_seen_r;
  logic           [EPOCH_W-1:0] epoch_r;
  orm_llr_scale_t [        1:0] bank_r;
  logic                         new_epoch;
  orm_llr_scale_t               scale;

  assign new_epoch = !epoch_seen_r || (i_tag.epoch != epoch_r);
  assign scale     = new_epoch ? i_cfg.llr_scale : bank_r[i_tag.epoch[0]];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_seen_r <= 1'b0;
      epoch_r      <= '0;
      bank_r       <= {2{i_cfg.llr_scale}};
    end else if (i_valid) begin
      epoch_seen_r <= 1'b1;
      epoch_r      <= i_tag.epoch;
      if (new_epoch) begin
        bank_r[i_tag.epoch[0]] <= i_cfg.llr_scale;
      end
    end
  end

  // ===========================================================================
  // Input register
  // ===========================================================================

  logic                         in_valid_r;
  orm_llr_side_t                in_side_r;
  orm_symm_vec_t  [NUM_DIM-1:0] in_symm_r;
  orm_llr_scale_t               in_scale_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      in_side_r.pre   <= i_tag.pre;
      in_side_r.first <= i_tag.first;
      in_side_r.beat  <= i_tag.beat;
      in_side_r.seg   <= i_tag.seg;
      in_side_r.good  <= i_tag.good;
      in_side_r.emit  <= i_tag.emit;
      in_symm_r       <= i_symm;
      in_scale_r      <= scale;
    end
  end

  // ===========================================================================
  // LLRs
  // ===========================================================================

  logic                            llr_valid;
  orm_llr_side_t                   llr_side;
  logic          [AXIS_DATA_W-1:0] llr_data;
  logic                            next_first;

  orm_llr_calc u_calc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (in_valid_r),
      .i_side      (in_side_r),
      .i_symm      (in_symm_r),
      .i_scale     (in_scale_r),
      .o_valid     (llr_valid),
      .o_side      (llr_side),
      .o_next_first(next_first),
      .o_data      (llr_data)
  );

  // The engine drop travels with the beats so that it marks the segment
  // whose first beat came in with it or later.
  logic [LLR_LATENCY-1:0] eng_drop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eng_drop_r <= '0;
    end else begin
      eng_drop_r <= {eng_drop_r[LLR_LATENCY-2:0], i_eng_drop};
    end
  end

  // ===========================================================================
  // Segment admission
  // ===========================================================================

  logic          [FIFO_CNT_W-1:0] held;
  logic          [FIFO_CNT_W-1:0] next_held;
  logic                           seg_beat;
  logic                           first_beat;
  logic                           room;
  logic                           admit;
  logic                           drop;
  logic                           out_beat;
  logic                           last_out;
  logic                           wr_en;
  logic                           open_r;
  logic                           dropped_r;
  orm_llr_user_t                  user;
  orm_llr_user_t                  user_r;

  assign seg_beat   = llr_valid && !llr_side.pre;
  assign first_beat = seg_beat && llr_side.first;
  assign room       = held <= FIFO_CNT_W'(FIFO_BEATS - OUT_BEATS);
  assign admit      = first_beat && llr_side.emit && room;
  assign drop       = first_beat && llr_side.emit && !room;
  assign out_beat   = llr_side.beat < BEAT_W'(OUT_BEATS);
  assign last_out   = llr_side.beat == BEAT_W'(OUT_BEATS - 1);
  assign wr_en      = seg_beat && out_beat && (admit || (!llr_side.first && open_r));

  always_comb begin
    user.dropped  = dropped_r || eng_drop_r[LLR_LATENCY-1];
    user.invalid  = !llr_side.good;
    user.seg      = llr_side.seg;
    user.sf_start = (llr_side.seg == '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r    <= 1'b0;
      dropped_r <= 1'b0;
    end else begin
      if (first_beat) begin
        open_r <= admit && !last_out;
      end else if (wr_en && last_out) begin
        open_r <= 1'b0;
      end
      if (admit) begin
        dropped_r <= 1'b0;
      end else if (drop || eng_drop_r[LLR_LATENCY-1]) begin
        dropped_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (admit) begin
      user_r <= user;
    end
  end

  // The drop pulse leaves a register, because the monitor's totals take it
  // in the same clock. It is formed a clock early from the beat that the
  // calculation holds next and the FIFO fill after this clock.
  logic drop_nxt;
  logic drop_r;

  assign drop_nxt = next_first && (next_held > FIFO_CNT_W'(FIFO_BEATS - OUT_BEATS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_r <= 1'b0;
    end else begin
      drop_r <= drop_nxt;
    end
  end

  assign o_drop = drop_r;

  // ===========================================================================
  // FIFO
  // ===========================================================================

  orm_llr_word_t                   wr_word;
  logic          [AXIS_DATA_W-1:0] keep_bits;

  // Pilots of the last beat are cleared through the byte mask of TKEEP.
  always_comb begin
    for (int byte_index = 0; byte_index < AXIS_KEEP_W; byte_index++) begin
      keep_bits[8*byte_index+:8] = {8{LAST_KEEP[byte_index]}};
    end
    wr_word.user = admit ? user : user_r;
    wr_word.last = last_out;
    wr_word.data = last_out ? (llr_data & keep_bits) : llr_data;
  end

  orm_llr_fifo u_fifo (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_wr_en      (wr_en),
      .i_wr_word    (wr_word),
      .o_held       (held),
      .o_next_held  (next_held),
      .o_axis_tvalid(o_axis_tvalid),
      .i_axis_tready(i_axis_tready),
      .o_axis_tdata (o_axis_tdata),
      .o_axis_tkeep (o_axis_tkeep),
      .o_axis_tlast (o_axis_tlast),
      .o_axis_tuser (o_axis_tuser)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [BEAT_W-1:0] expect_beat_r;
  logic              in_segment_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_segment_r  <= 1'b0;
      expect_beat_r <= '0;
    end else if (seg_beat) begin
      in_segment_r  <= (llr_side.beat != BEAT_W'(SEG_BEATS - 1));
      expect_beat_r <= llr_side.beat + 1'b1;
    end
  end

  ap_beat_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    seg_beat |-> (llr_side.first == (llr_side.beat == '0)) &&
                 (in_segment_r ? (llr_side.beat == expect_beat_r) : llr_side.first))
  else $error("orm_llr: segment beats out of order or cut short");

  ap_whole_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    admit |-> held <= FIFO_CNT_W'(FIFO_BEATS - OUT_BEATS))
  else $error("orm_llr: segment admitted without room for all of it");

  ap_write_in_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_en |-> admit || open_r)
  else $error("orm_llr: beat written outside an admitted segment");

  ap_drop_closes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop |-> !wr_en ##1 !open_r)
  else $error("orm_llr: beat of a dropped segment written");

  logic [BEAT_W-1:0] packet_beats_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      packet_beats_r <= '0;
    end else if (wr_en) begin
      packet_beats_r <= last_out ? '0 : packet_beats_r + 1'b1;
    end
  end

  ap_packet_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_en |-> llr_side.beat == packet_beats_r && (admit == (packet_beats_r == '0)))
  else $error("orm_llr: packet not written as beats 0 to OUT_BEATS - 1");

  ap_drop_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_drop == drop)
  else $error("orm_llr: registered drop pulse apart from the drop");

  ap_no_preamble :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_en |-> !llr_side.pre)
  else $error("orm_llr: preamble beat written");
`endif

endmodule
