// UL egress: frame builder, core-domain frame store, clock crossing and MAC transmit side.
module gfh_egress
  import gfh_pkg::*;
  import gfh_egr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_mac_clk,
    input logic i_mac_rst_n,

    input tb_state_t i_tb,
    input cfg_t      i_cfg,

    // GRANTS FROM THE TRANSMIT SCHEDULER
    input  logic      i_grant_valid,
    input  ul_grant_t i_grant,
    output logic      o_grant_ready,

    // CAPTURE BUFFER
    output logic                o_buf_req,
    output logic [STREAM_W-1:0] o_buf_stream,
    output logic                o_buf_parity,
    output logic [   PRB_W-1:0] o_buf_prb,
    output logic [         2:0] o_buf_word,
    input  logic                i_buf_gnt,
    input  logic [   MAC_W-1:0] i_buf_data,

    // ACCOUNTING TO THE SCHEDULER
    output logic [            1:0] o_departed_beats,
    output logic                   o_rel_drop,
    output logic [FRAME_LEN_W-1:0] o_rel_drop_beats,
    output logic [  FRAME_LEN_W:0] o_store_free,

    // MAC TX
    output logic                  o_mac_tx_tvalid,
    output logic [     MAC_W-1:0] o_mac_tx_tdata,
    output logic [MAC_KEEP_W-1:0] o_mac_tx_tkeep,
    output logic                  o_mac_tx_tlast,
    output logic                  o_mac_tx_tuser,
    input  logic                  i_mac_tx_tready,

    output cnt_inc_t             o_cnt_inc,
    output logic     [IRQ_W-1:0] o_irq_evt
);

  localparam int unsigned UL_STREAM_CNT = 4;  // counters per UL stream
  localparam int unsigned XF_WIDTH = $bits(egr_beat_t);

  // BUILDER TO STORE
  logic                        alloc_valid;
  logic      [STORE_CNT_W-1:0] alloc_words;
  logic      [FRAME_LEN_W-1:0] alloc_length;
  time_t                       alloc_deadline;
  logic      [   STREAM_W-1:0] alloc_stream;
  logic                        alloc_vlan;
  logic                        alloc_ready;
  logic                        wr_valid;
  logic      [    STORE_W-1:0] wr_data;
  logic                        wr_end;
  logic      [STORE_CNT_W-1:0] free_words;

  // CROSSING FIFO
  logic                        xf_wr_valid;
  egr_beat_t                   xf_wr_beat;
  logic                        xf_wr_ready;
  logic                        xf_wr_peer_rst;
  logic      [ XF_LEVEL_W-1:0] xf_wr_level;
  logic      [            1:0] xf_wr_read_inc;
  logic                        xf_rd_valid;
  logic      [   XF_WIDTH-1:0] xf_rd_data;
  logic                        xf_rd_ready;
  logic                        xf_rd_peer_rst;
  logic                        mac_cut;
  logic                        core_cut;
  logic      [     DONE_W-1:0] mac_done_gray;
  logic      [     DONE_W-1:0] core_done_gray;

  // STORE EVENTS
  logic                        late_drop;
  logic      [   STREAM_W-1:0] late_stream;
  logic                        frame_sent;
  logic                        frame_cut;
  logic      [   STREAM_W-1:0] cut_stream;
  logic      [            1:0] frames_lost;

  gfh_egr_builder u_builder (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_dst_mac       (i_cfg.dst_mac),
      .i_src_mac       (i_cfg.src_mac),
      .i_ethertype     (i_cfg.ethertype),
      .i_vlan_tci      (i_cfg.vlan_tci),
      .i_grant_valid   (i_grant_valid),
      .i_grant         (i_grant),
      .o_grant_ready   (o_grant_ready),
      .o_alloc_valid   (alloc_valid),
      .o_alloc_words   (alloc_words),
      .o_alloc_length  (alloc_length),
      .o_alloc_deadline(alloc_deadline),
      .o_alloc_stream  (alloc_stream),
      .o_alloc_vlan    (alloc_vlan),
      .i_alloc_ready   (alloc_ready),
      .o_buf_req       (o_buf_req),
      .o_buf_stream    (o_buf_stream),
      .o_buf_parity    (o_buf_parity),
      .o_buf_prb       (o_buf_prb),
      .o_buf_word      (o_buf_word),
      .i_buf_gnt       (i_buf_gnt),
      .i_buf_data      (i_buf_data),
      .o_wr_valid      (wr_valid),
      .o_wr_data       (wr_data),
      .o_wr_end        (wr_end)
  );

  gfh_egr_store u_store (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_now             (i_tb.now),
      .i_guard           (i_cfg.ul_guard),
      .i_alloc_valid     (alloc_valid),
      .i_alloc_words     (alloc_words),
      .i_alloc_length    (alloc_length),
      .i_alloc_deadline  (alloc_deadline),
      .i_alloc_stream    (alloc_stream),
      .i_alloc_vlan      (alloc_vlan),
      .o_alloc_ready     (alloc_ready),
      .o_free_words      (free_words),
      .i_wr_valid        (wr_valid),
      .i_wr_data         (wr_data),
      .i_wr_end          (wr_end),
      .o_xf_valid        (xf_wr_valid),
      .o_xf_beat         (xf_wr_beat),
      .i_xf_ready        (xf_wr_ready),
      .i_xf_level        (xf_wr_level),
      .i_xf_read_inc     (xf_wr_read_inc),
      .i_xf_peer_rst     (xf_wr_peer_rst),
      .i_xf_cut          (core_cut),
      .i_xf_done         (core_done_gray),
      .o_late_drop       (late_drop),
      .o_late_stream     (late_stream),
      .o_beats_drop      (o_rel_drop),
      .o_beats_drop_count(o_rel_drop_beats),
      .o_frame_sent      (frame_sent),
      .o_frame_cut       (frame_cut),
      .o_cut_stream      (cut_stream),
      .o_frames_lost     (frames_lost)
  );

  gfh_async_fifo #(
      .WIDTH(XF_WIDTH),
      .DEPTH(XF_DEPTH)
  ) u_crossing (
      .i_wr_clk     (i_clk),
      .i_wr_rst_n   (i_rst_n),
      .i_wr_valid   (xf_wr_valid),
      .i_wr_data    (xf_wr_beat),
      .o_wr_ready   (xf_wr_ready),
      .o_wr_peer_rst(xf_wr_peer_rst),
      .o_wr_level   (xf_wr_level),
      .o_wr_read_inc(xf_wr_read_inc),
      .i_rd_clk     (i_mac_clk),
      .i_rd_rst_n   (i_mac_rst_n),
      .o_rd_valid   (xf_rd_valid),
      .o_rd_data    (xf_rd_data),
      .i_rd_ready   (xf_rd_ready),
      .o_rd_peer_rst(xf_rd_peer_rst)
  );

  gfh_egr_mac_side u_mac_side (
      .i_mac_clk  (i_mac_clk),
      .i_mac_rst_n(i_mac_rst_n),
      .i_xf_valid (xf_rd_valid),
      .i_xf_beat  (egr_beat_t'(xf_rd_data)),
      .o_xf_ready (xf_rd_ready),
      .i_core_rst (xf_rd_peer_rst),
      .o_tx_tvalid(o_mac_tx_tvalid),
      .o_tx_tdata (o_mac_tx_tdata),
      .o_tx_tkeep (o_mac_tx_tkeep),
      .o_tx_tlast (o_mac_tx_tlast),
      .o_tx_tuser (o_mac_tx_tuser),
      .i_tx_tready(i_mac_tx_tready),
      .o_cut      (mac_cut),
      .o_done_gray(mac_done_gray)
  );

  // Cuts are more than 128 MAC cycles apart, far more than the pulse synchronizer needs.
  gfh_pulse_sync u_cut_sync (
      .i_src_clk  (i_mac_clk),
      .i_src_rst_n(i_mac_rst_n),
      .i_src_pulse(mac_cut),
      .i_dst_clk  (i_clk),
      .i_dst_rst_n(i_rst_n),
      .o_dst_pulse(core_cut)
  );

  gfh_sync2_bus #(
      .WIDTH(DONE_W)
  ) u_done_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (mac_done_gray),
      .o_q    (core_done_gray)
  );

  // Egress uses the time, the guard and the Ethernet settings but for the tag setting, which comes
  // with each grant.
  logic unused_inputs;
  assign unused_inputs = ^{
    i_tb.locked,
    i_tb.slot,
    i_tb.sym,
    i_tb.sym_start,
    i_tb.step,
    i_cfg.dl_open,
    i_cfg.dl_close,
    i_cfg.dl_playout,
    i_cfg.ul_open,
    i_cfg.ul_close,
    i_cfg.ul_txwin,
    i_cfg.shaper_inc,
    i_cfg.bucket_bytes,
    i_cfg.vlan_en,
    i_cfg.jumbo
  };

  // ACCOUNTING
  assign o_departed_beats = xf_wr_read_inc;
  assign o_store_free = (FRAME_LEN_W + 1)'(free_words) << $clog2(STORE_WORD_BYTES);

  // COUNTERS AND INTERRUPT
  always_comb begin
    o_cnt_inc                  = '0;
    o_cnt_inc[C_TX_FRAMES]     = CNT_INC_W'(frame_sent);
    o_cnt_inc[C_TX_RESET_LOSS] = CNT_INC_W'(frames_lost);
    for (int s = 0; s < NSTREAM; s++) begin
      o_cnt_inc[C_UL_STREAM+UL_STREAM_CNT*s+CU_TX_DROP_RELEASE] =
          CNT_INC_W'(late_drop && (late_stream == STREAM_W'(s))) +
          CNT_INC_W'(frame_cut && (cut_stream == STREAM_W'(s)));
    end
    o_irq_evt              = '0;
    o_irq_evt[IRQ_TX_DROP] = late_drop;
  end

endmodule
