// Ingress: MAC receive, clock crossing, frame store, parser, classifier and its counters.
module gfh_ingress
  import gfh_pkg::*;
  import gfh_ing_pkg::*;
(
    // CLOCKS AND RESETS
    input logic i_clk,
    input logic i_rst_n,
    input logic i_mac_clk,
    input logic i_mac_rst_n,

    // MAC RX
    input logic                  i_mac_rx_tvalid,
    input logic [     MAC_W-1:0] i_mac_rx_tdata,
    input logic [MAC_KEEP_W-1:0] i_mac_rx_tkeep,
    input logic                  i_mac_rx_tlast,
    input logic                  i_mac_rx_tuser,

    // SHARED STATE
    input tb_state_t                     i_tb,
    input cfg_t                          i_cfg,
    input car_cfg_sched_t [NCARRIER-1:0] i_car,

    // C-PLANE RECORDS
    output logic        o_cp_valid,
    output logic        o_cp_ul,
    output cplane_rec_t o_cp_rec,

    // DL U-PLANE PAYLOAD
    output logic                    o_up_valid,
    output logic     [   MAC_W-1:0] o_up_data,
    output logic     [         3:0] o_up_bytes,
    output logic                    o_up_first,
    output logic                    o_up_last,
    output logic     [STREAM_W-1:0] o_up_stream,
    output sym_idx_t                o_up_sym_idx,
    output logic     [   PRB_W-1:0] o_up_start_prb,
    output logic     [  NPRB_W-1:0] o_up_num_prb,
    output logic     [ WIDTH_W-1:0] o_up_width,
    output time_t                   o_up_arrival,
    input  logic                    i_up_ready,

    // EXPONENT OVERFLOW FROM THE DECOMPRESSOR
    input logic                i_exp_ovf,
    input logic [STREAM_W-1:0] i_exp_ovf_stream,

    // EVENTS
    output cnt_inc_t             o_cnt_inc,
    output logic     [IRQ_W-1:0] o_irq_evt
);

  localparam int unsigned FIFO_DEPTH = 16;

  // Only the time of day is taken from the time base.
  /* verilator lint_off UNUSEDSIGNAL */
  tb_state_t unused_tb;
  assign unused_tb = i_tb;
  /* verilator lint_on UNUSEDSIGNAL */

  // MAC SIDE
  logic      mac_push;
  ing_beat_t mac_beat;
  logic      mac_ready;
  logic      mac_core_rst;

  gfh_ing_mac_side u_mac_side (
      .i_mac_clk  (i_mac_clk),
      .i_mac_rst_n(i_mac_rst_n),
      .i_rx_tvalid(i_mac_rx_tvalid),
      .i_rx_tdata (i_mac_rx_tdata),
      .i_rx_tkeep (i_mac_rx_tkeep),
      .i_rx_tlast (i_mac_rx_tlast),
      .i_rx_tuser (i_mac_rx_tuser),
      .o_push     (mac_push),
      .o_beat     (mac_beat),
      .i_ready    (mac_ready),
      .i_core_rst (mac_core_rst)
  );

  // CLOCK CROSSING
  logic                             cross_valid;
  ing_beat_t                        cross_beat;
  logic                             cross_ready;
  logic                             cross_mac_rst;
  logic      [$clog2(FIFO_DEPTH):0] cross_level;
  // The departed-beat count of the crossing FIFO serves the egress shaper only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [                 1:0] cross_read_inc;
  /* verilator lint_on UNUSEDSIGNAL */

  gfh_async_fifo #(
      .WIDTH($bits(ing_beat_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_cross_fifo (
      .i_wr_clk     (i_mac_clk),
      .i_wr_rst_n   (i_mac_rst_n),
      .i_wr_valid   (mac_push),
      .i_wr_data    (mac_beat),
      .o_wr_ready   (mac_ready),
      .o_wr_peer_rst(mac_core_rst),
      .o_wr_level   (cross_level),
      .o_wr_read_inc(cross_read_inc),
      .i_rd_clk     (i_clk),
      .i_rd_rst_n   (i_rst_n),
      .o_rd_valid   (cross_valid),
      .o_rd_data    (cross_beat),
      .i_rd_ready   (cross_ready),
      .o_rd_peer_rst(cross_mac_rst)
  );

  // FRAME STORE
  logic                         desc_valid;
  ing_desc_t                    desc;
  logic                         desc_ready;
  logic                         rd_req;
  logic      [STORE_ADDR_W-1:0] rd_addr;
  logic                         rd_gnt;
  logic      [STORE_WORD_W-1:0] rd_data;
  logic      [  STORE_ADDR_W:0] release_ptr;
  logic                         ev_commit;
  logic                         ev_mac_error;
  logic                         ev_drop;
  logic                         ev_cut;

  gfh_ing_store u_store (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_now         (i_tb.now),
      .i_beat_valid  (cross_valid),
      .i_beat        (cross_beat),
      .o_beat_ready  (cross_ready),
      .i_mac_rst     (cross_mac_rst),
      .o_desc_valid  (desc_valid),
      .o_desc        (desc),
      .i_desc_ready  (desc_ready),
      .i_rd_req      (rd_req),
      .i_rd_addr     (rd_addr),
      .o_rd_gnt      (rd_gnt),
      .o_rd_data     (rd_data),
      .i_release     (release_ptr),
      .o_ev_commit   (ev_commit),
      .o_ev_mac_error(ev_mac_error),
      .o_ev_drop     (ev_drop),
      .o_ev_cut      (ev_cut)
  );

  // FETCH
  logic      word_valid;
  ing_word_t word;
  logic      word_pop;

  gfh_ing_fetch u_fetch (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_desc_valid(desc_valid),
      .i_desc      (desc),
      .o_desc_ready(desc_ready),
      .o_rd_req    (rd_req),
      .o_rd_addr   (rd_addr),
      .i_rd_gnt    (rd_gnt),
      .i_rd_data   (rd_data),
      .o_release   (release_ptr),
      .o_word_valid(word_valid),
      .o_word      (word),
      .i_word_pop  (word_pop)
  );

  // PARSER
  logic                                          hdr_valid;
  logic      [            2:0][STORE_WORD_W-1:0] hdr_words;
  logic      [FRAME_LEN_W-1:0]                   hdr_length;
  time_t                                         hdr_arrival;
  logic                                          hdr_wait;
  logic                                          dec_valid;
  logic                                          dec_accept;
  ing_uctx_t                                     dec_ctx;

  gfh_ing_parser u_parser (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_word_valid  (word_valid),
      .i_word        (word),
      .o_word_pop    (word_pop),
      .o_hdr_valid   (hdr_valid),
      .o_hdr_words   (hdr_words),
      .o_hdr_length  (hdr_length),
      .o_hdr_arrival (hdr_arrival),
      .o_hdr_wait    (hdr_wait),
      .i_dec_valid   (dec_valid),
      .i_dec_accept  (dec_accept),
      .i_dec_ctx     (dec_ctx),
      .o_up_valid    (o_up_valid),
      .o_up_data     (o_up_data),
      .o_up_bytes    (o_up_bytes),
      .o_up_first    (o_up_first),
      .o_up_last     (o_up_last),
      .o_up_stream   (o_up_stream),
      .o_up_sym_idx  (o_up_sym_idx),
      .o_up_start_prb(o_up_start_prb),
      .o_up_num_prb  (o_up_num_prb),
      .o_up_width    (o_up_width),
      .o_up_arrival  (o_up_arrival),
      .i_up_ready    (i_up_ready)
  );

  // CHECKS
  logic                       cls_valid;
  ing_class_e                 cls;
  logic        [         3:0] cls_type;
  logic        [STREAM_W-1:0] cls_stream;
  logic        [   SEQ_W-1:0] cls_seq;
  cplane_rec_t                cls_rec;

  gfh_ing_check u_check (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (i_cfg),
      .i_car       (i_car),
      .i_hdr_valid (hdr_valid),
      .i_hdr_words (hdr_words),
      .i_length    (hdr_length),
      .i_arrival   (hdr_arrival),
      .i_wait      (hdr_wait),
      .o_dec_valid (dec_valid),
      .o_dec_accept(dec_accept),
      .o_dec_ctx   (dec_ctx),
      .o_cls_valid (cls_valid),
      .o_cls       (cls),
      .o_cls_type  (cls_type),
      .o_cls_stream(cls_stream),
      .o_cls_seq   (cls_seq),
      .o_cls_rec   (cls_rec)
  );

  // SEQUENCE CHECK
  localparam logic [1:0] PLANE_DL_C = 2'd0;
  localparam logic [1:0] PLANE_DL_U = 2'd1;
  localparam logic [1:0] PLANE_UL_C = 2'd2;

  logic                accepted;
  logic [         1:0] plane;
  logic                gap_valid;
  logic [         1:0] gap_plane;
  logic [STREAM_W-1:0] gap_stream;
  logic [   SEQ_W-1:0] gap;

  assign accepted = cls_valid && (cls == CLS_ACCEPT);

  always_comb begin
    unique case (cls_type)
      MSG_UL_C: plane = PLANE_UL_C;
      MSG_DL_U: plane = PLANE_DL_U;
      default:  plane = PLANE_DL_C;
    endcase
  end

  gfh_ing_seq u_seq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (accepted),
      .i_plane     (plane),
      .i_stream    (cls_stream),
      .i_seq       (cls_seq),
      .o_gap_valid (gap_valid),
      .o_gap_plane (gap_plane),
      .o_gap_stream(gap_stream),
      .o_gap       (gap)
  );

  // C-PLANE RECORDS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_cp_valid <= 1'b0;
    else o_cp_valid <= accepted && (cls_type != MSG_DL_U);
  end

  always_ff @(posedge i_clk) begin
    if (accepted) begin
      o_cp_ul  <= cls_type == MSG_UL_C;
      o_cp_rec <= cls_rec;
    end
  end

  // COUNTERS AND INTERRUPT
  cnt_inc_t cnt_nxt;

  always_comb begin
    cnt_nxt = '0;
    cnt_nxt[C_RX_FRAMES] = CNT_INC_W'(ev_commit);
    cnt_nxt[C_MAC_ERROR] = CNT_INC_W'(ev_mac_error);
    cnt_nxt[C_ING_DROP] = CNT_INC_W'(ev_drop);
    cnt_nxt[C_RX_RESET_LOSS] = CNT_INC_W'(ev_cut);
    cnt_nxt[C_NOT_FOR_US] = CNT_INC_W'(cls_valid && (cls == CLS_NOT_FOR_US));
    cnt_nxt[C_MALFORMED] = CNT_INC_W'(cls_valid && (cls == CLS_MALFORMED));
    for (int s = 0; s < NSTREAM; s++) begin
      cnt_nxt[C_DL_STREAM+8*s+CD_MALFORMED] =
          CNT_INC_W'(cls_valid && (cls == CLS_MALFORMED_DL) && (cls_stream == STREAM_W'(s))) +
          CNT_INC_W'(i_exp_ovf && (i_exp_ovf_stream == STREAM_W'(s)));
      cnt_nxt[C_UL_STREAM+4*s+CU_MALFORMED] =
          CNT_INC_W'(cls_valid && (cls == CLS_MALFORMED_UL) && (cls_stream == STREAM_W'(s)));
      if (gap_valid && (gap_stream == STREAM_W'(s))) begin
        unique case (gap_plane)
          PLANE_DL_C: cnt_nxt[C_DL_STREAM+8*s+CD_SEQ_GAP_C] = CNT_INC_W'(gap);
          PLANE_DL_U: cnt_nxt[C_DL_STREAM+8*s+CD_SEQ_GAP_U] = CNT_INC_W'(gap);
          default: cnt_nxt[C_UL_STREAM+4*s+CU_SEQ_GAP_C] = CNT_INC_W'(gap);
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cnt_inc <= '0;
      o_irq_evt <= '0;
    end else begin
      o_cnt_inc <= cnt_nxt;
      o_irq_evt <= '0;
      o_irq_evt[IRQ_ING_DROP] <= ev_mac_error || ev_drop;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_cp_no_u :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cp_valid |-> o_cp_rec.num_sym != '0);

  a_cross_never_full :
  assert property (@(posedge i_mac_clk) disable iff (!i_mac_rst_n) cross_level < ($clog2(
      FIFO_DEPTH
  ) + 1)'(FIFO_DEPTH))
  else $error("gfh_ingress: crossing FIFO full, the core side fell behind the line");

  a_up_not_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_up_valid);
`endif

endmodule
