// Sequence IDs seen at the MAC TX port, followed for one stream.
module gfh_egr_seq_check
  import gfh_pkg::*;
  import gfh_egr_pkg::*;
#(
    localparam int unsigned MIN_BEATS = 8,  // 60-byte frame
    localparam int unsigned HIGH_LANE = 4,
    localparam int unsigned INDEX_W   = 4
) (
    input logic i_mac_clk,
    input logic i_mac_rst_n,

    // CROSSING FIFO AND CORE RESET
    input logic      i_xf_valid,
    input egr_beat_t i_xf_beat,
    input logic      o_xf_ready,
    input logic      i_core_rst,

    // MAC TX
    input logic             o_tx_tvalid,
    input logic [MAC_W-1:0] o_tx_tdata,
    input logic             o_tx_tlast,
    input logic             o_tx_tuser,
    input logic             i_tx_tready,

    // INTERNAL STATE
    input logic [ NSTREAM-1:0][SEQ_W-1:0] seq_r,
    input logic [STREAM_W-1:0]            out_stream_r,
    input logic                           in_frame_r,
    input logic                           discard_r,
    input logic                           reset_cut_r,
    input logic                           first_r,
    input logic                           overdue_r,
    input logic [         7:0]            wait_r
);

  // TRACKED STREAM
  logic [STREAM_W-1:0] track_stream;

  always_ff @(posedge i_mac_clk) track_stream <= track_stream;

  logic init_r = 1'b1;

  always_ff @(posedge i_mac_clk) init_r <= 1'b0;

  // FRAMES FROM THE STORE
  // The store releases whole frames of at least 8 beats. Every beat of a frame carries its
  // stream and lane choice, beat 2 and no other carries the empty ID byte, and a reset of either
  // domain empties the crossing FIFO, so the next beat read starts a frame.
  logic                read;
  logic [ INDEX_W-1:0] index_r;  // beat of the frame being read
  logic [STREAM_W-1:0] stream_r;
  logic                high_r;

  assign read = i_xf_valid && o_xf_ready;

  always_ff @(posedge i_mac_clk) begin
    if (!i_mac_rst_n || i_core_rst) index_r <= '0;
    else if (read) index_r <= i_xf_beat.last ? '0 : index_r + ((index_r == '1) ? '0 : 1'b1);
    if (read && (index_r == '0)) begin
      stream_r <= i_xf_beat.stream;
      high_r   <= i_xf_beat.stamp_high;
    end
  end

  always_comb begin
    if (init_r) assume (!i_mac_rst_n);
    if (i_core_rst || !i_mac_rst_n) assume (!i_xf_valid);
    if (i_xf_valid) begin
      assume (i_xf_beat.stamp == (index_r == INDEX_W'(STAMP_BEAT)));
      if (i_xf_beat.last) assume (index_r >= INDEX_W'(MIN_BEATS - 1));
      if (index_r != '0) begin
        assume (i_xf_beat.stream == stream_r);
        assume (i_xf_beat.stamp_high == high_r);
      end
      if (i_xf_beat.stamp) begin
        if (i_xf_beat.stamp_high)
          assume (i_xf_beat.data[8*HIGH_LANE+:8] == 8'h00);
          else assume (i_xf_beat.data[7:0] == 8'h00);
      end
    end
  end

  // FRAMES AT THE PORT
  // A frame that completes without the error flag takes the next ID of its stream, from 0
  // after a MAC-domain reset. The ID is read from beat 2 as it leaves.
  logic               take;
  logic [INDEX_W-1:0] port_index_r;
  logic               seen_r;  // ID of the tracked stream's frame on the port seen
  logic [  SEQ_W-1:0] seen_id_r;
  logic [  SEQ_W-1:0] expect_r;
  logic               mine;
  logic [  SEQ_W-1:0] id_byte;

  assign take    = o_tx_tvalid && i_tx_tready;
  assign mine    = (stream_r == track_stream);
  assign id_byte = high_r ? o_tx_tdata[8*HIGH_LANE+:8] : o_tx_tdata[7:0];

  always_ff @(posedge i_mac_clk) begin
    if (!i_mac_rst_n) begin
      port_index_r <= '0;
      seen_r       <= 1'b0;
      expect_r     <= '0;
    end else if (take) begin
      port_index_r <= o_tx_tlast ? '0 : port_index_r + ((port_index_r == '1) ? '0 : 1'b1);
      if (o_tx_tlast) seen_r <= 1'b0;
      else if ((port_index_r == INDEX_W'(STAMP_BEAT)) && mine) seen_r <= 1'b1;
      if (port_index_r == INDEX_W'(STAMP_BEAT)) seen_id_r <= id_byte;
      if (o_tx_tlast && !o_tx_tuser && mine) expect_r <= expect_r + 1'b1;
    end
  end

  always_comb begin
    if (!init_r && i_mac_rst_n && take && o_tx_tlast && !o_tx_tuser && mine) begin
      a_id_seen : assert (seen_r);
      a_id_next : assert (seen_id_r == expect_r);
    end
  end

  // SUPPORTING INVARIANTS
  // The output register is one beat ahead of the port, so the read and port beat counts differ by
  // at most one, except while a cut frame is ended or its rest is discarded.
  logic doomed;  // a core reset has cut the frame on the port, and its abort beat is not loaded

  assign doomed = in_frame_r && reset_cut_r;

  always_comb begin
    if (!init_r && i_mac_rst_n) begin
      a_counter : assert (seq_r[track_stream] == expect_r);
      if (seen_r) a_seen_current : assert (seen_id_r == expect_r);
      a_seen_position : assert (seen_r == (mine && (port_index_r > INDEX_W'(STAMP_BEAT))));
      if (reset_cut_r) a_cut_in_frame : assert (in_frame_r);
      if (overdue_r || (wait_r != '0)) a_waiting : assert (o_tx_tvalid && first_r && !o_tx_tuser);
      if (o_tx_tuser) a_abort_not_first : assert (!first_r);
      if (o_tx_tvalid && o_tx_tuser) a_abort_last : assert (o_tx_tlast && !in_frame_r);
      if (o_tx_tvalid && !o_tx_tuser) begin
        a_last_loaded : assert (o_tx_tlast == !in_frame_r);
        a_first_loaded : assert (first_r == (port_index_r == '0));
        a_out_stream : assert (out_stream_r == stream_r);
        if (o_tx_tlast) a_long_frame : assert (port_index_r >= INDEX_W'(MIN_BEATS - 1));
        if (port_index_r == INDEX_W'(STAMP_BEAT)) a_stamped : assert (id_byte == seq_r[stream_r]);
      end
      if (!discard_r && !doomed) begin
        if (o_tx_tvalid && !o_tx_tuser) begin
          a_read_ahead :
          assert (index_r == (o_tx_tlast ? '0 : port_index_r + ((port_index_r == '1) ? '0 : 1'b1)));
        end
        if (!o_tx_tvalid) begin
          a_read_level : assert (index_r == port_index_r);
          a_idle : assert (in_frame_r == (index_r != '0));
        end
      end
      if (doomed) a_doomed_empty : assert (index_r == '0);
      if (o_tx_tvalid && o_tx_tuser && !discard_r) a_abort_empty : assert (index_r == '0);
      if (discard_r) begin
        a_discard : assert (!in_frame_r && (index_r != '0));
        a_discard_port :
        assert (o_tx_tvalid ? (o_tx_tuser && (port_index_r == 1)) : (port_index_r == '0));
      end
    end
  end

endmodule

// MAC transmit side
module gfh_egr_seq_formal
  import gfh_pkg::*;
  import gfh_egr_pkg::*;
(
    input logic      i_mac_clk,
    input logic      i_mac_rst_n,
    input logic      i_xf_valid,
    input egr_beat_t i_xf_beat,
    input logic      i_core_rst,
    input logic      i_tx_tready
);

  logic                  xf_ready;
  logic                  tx_tvalid;
  logic [     MAC_W-1:0] tx_tdata;
  logic [MAC_KEEP_W-1:0] tx_tkeep;
  logic                  tx_tlast;
  logic                  tx_tuser;
  logic                  cut;
  logic [    DONE_W-1:0] done_gray;

  gfh_egr_mac_side u_mac_side (
      .i_mac_clk  (i_mac_clk),
      .i_mac_rst_n(i_mac_rst_n),
      .i_xf_valid (i_xf_valid),
      .i_xf_beat  (i_xf_beat),
      .o_xf_ready (xf_ready),
      .i_core_rst (i_core_rst),
      .o_tx_tvalid(tx_tvalid),
      .o_tx_tdata (tx_tdata),
      .o_tx_tkeep (tx_tkeep),
      .o_tx_tlast (tx_tlast),
      .o_tx_tuser (tx_tuser),
      .i_tx_tready(i_tx_tready),
      .o_cut      (cut),
      .o_done_gray(done_gray)
  );

endmodule

bind gfh_egr_mac_side gfh_egr_seq_check u_seq_check (
    .i_mac_clk   (i_mac_clk),
    .i_mac_rst_n (i_mac_rst_n),
    .i_xf_valid  (i_xf_valid),
    .i_xf_beat   (i_xf_beat),
    .o_xf_ready  (o_xf_ready),
    .i_core_rst  (i_core_rst),
    .o_tx_tvalid (o_tx_tvalid),
    .o_tx_tdata  (o_tx_tdata),
    .o_tx_tlast  (o_tx_tlast),
    .o_tx_tuser  (o_tx_tuser),
    .i_tx_tready (i_tx_tready),
    .seq_r       (seq_r),
    .out_stream_r(out_stream_r),
    .in_frame_r  (in_frame_r),
    .discard_r   (discard_r),
    .reset_cut_r (reset_cut_r),
    .first_r     (first_r),
    .overdue_r   (overdue_r),
    .wait_r      (wait_r)
);
