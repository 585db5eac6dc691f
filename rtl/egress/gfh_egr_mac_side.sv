// MAC-domain transmit side with sequence ID stamping and the abort beats that end a frame early.
module gfh_egr_mac_side
  import gfh_pkg::*;
  import gfh_egr_pkg::*;
(
    input logic i_mac_clk,
    input logic i_mac_rst_n,

    // CROSSING FIFO READ SIDE
    input  logic      i_xf_valid,
    input  egr_beat_t i_xf_beat,
    output logic      o_xf_ready,
    input  logic      i_core_rst,  // core side in reset, synchronized

    // MAC TX
    output logic                  o_tx_tvalid,
    output logic [     MAC_W-1:0] o_tx_tdata,
    output logic [MAC_KEEP_W-1:0] o_tx_tkeep,
    output logic                  o_tx_tlast,
    output logic                  o_tx_tuser,
    input  logic                  i_tx_tready,

    output logic              o_cut,       // a frame was ended after its first beat
    output logic [DONE_W-1:0] o_done_gray  // frames completed at the port, Gray count
);

  localparam int unsigned HIGH_LANE = 4;
  localparam int unsigned WAIT_W = $clog2(FIRST_WAIT_MAX + 1);

  // SEQUENCE COUNTERS
  logic [ NSTREAM-1:0][SEQ_W-1:0] seq_r;
  logic [STREAM_W-1:0]            out_stream_r;
  logic                           complete;

  assign complete = o_tx_tvalid && i_tx_tready && o_tx_tlast && !o_tx_tuser;

  always_ff @(posedge i_mac_clk) begin
    if (!i_mac_rst_n) seq_r <= '0;
    else if (complete) seq_r[out_stream_r] <= seq_r[out_stream_r] + 1'b1;
  end

  // LOAD
  // A frame cut by a core reset gets one more beat, with tlast and tuser, once the beat on the
  // port has been taken, so the port never changes a beat that the MAC has not accepted. A frame
  // whose first beat waited too long is ended the same way, and the rest of its beats are then
  // read from the FIFO without being presented.
  logic                  in_frame_r;  // a frame has started and its last beat is not loaded
  logic                  first_r;  // the beat in the output register starts a frame
  logic                  overdue_r;  // that first beat is cut once the MAC takes it
  logic                  discard_r;  // reading out the rest of a cut frame
  logic                  reset_cut_r;  // a core reset has cut the frame in progress
  logic                  load_ok;
  logic                  abort;
  logic                  cut;
  logic                  hold_cut;
  logic                  load_beat;
  logic                  drop_beat;
  logic                  load_abort;
  logic [     MAC_W-1:0] stamped;
  logic [MAC_KEEP_W-1:0] keep;

  assign load_ok    = !o_tx_tvalid || i_tx_tready;
  assign abort      = in_frame_r && (i_core_rst || reset_cut_r);
  assign hold_cut   = o_tx_tvalid && overdue_r;
  assign cut        = hold_cut && i_tx_tready;
  assign o_xf_ready = discard_r || (load_ok && !abort && !hold_cut);
  assign load_beat  = i_xf_valid && o_xf_ready && !discard_r;
  assign drop_beat  = i_xf_valid && discard_r;
  assign load_abort = (load_ok && abort) || cut;
  assign o_cut      = cut && !abort;

  always_comb begin
    stamped = i_xf_beat.data;
    if (i_xf_beat.stamp) begin
      if (i_xf_beat.stamp_high) stamped[8*HIGH_LANE+:8] = seq_r[i_xf_beat.stream];
      else stamped[7:0] = seq_r[i_xf_beat.stream];
    end
    if (!i_xf_beat.last || (i_xf_beat.tail_bytes == '0)) keep = '1;
    else keep = MAC_KEEP_W'({MAC_KEEP_W{1'b1}} >> (4'(MAC_KEEP_W) - 4'(i_xf_beat.tail_bytes)));
  end

  always_ff @(posedge i_mac_clk) begin
    if (!i_mac_rst_n) begin
      o_tx_tvalid <= 1'b0;
      o_tx_tkeep  <= '0;
      o_tx_tlast  <= 1'b0;
      o_tx_tuser  <= 1'b0;
      in_frame_r  <= 1'b0;
      first_r     <= 1'b0;
    end else begin
      if (load_abort) begin
        o_tx_tvalid <= 1'b1;
        o_tx_tkeep  <= '1;
        o_tx_tlast  <= 1'b1;
        o_tx_tuser  <= 1'b1;
        in_frame_r  <= 1'b0;
        first_r     <= 1'b0;
      end else if (load_beat) begin
        o_tx_tvalid <= 1'b1;
        o_tx_tkeep  <= keep;
        o_tx_tlast  <= i_xf_beat.last;
        o_tx_tuser  <= 1'b0;
        in_frame_r  <= !i_xf_beat.last;
        first_r     <= !in_frame_r;
      end else if (i_tx_tready) begin
        o_tx_tvalid <= 1'b0;
      end
    end
  end

  // The FIFO may restart while the MAC still holds the beat on the port, so the cut is kept
  // until the abort beat is loaded.
  always_ff @(posedge i_mac_clk) begin
    if (!i_mac_rst_n || load_abort) reset_cut_r <= 1'b0;
    else if (abort) reset_cut_r <= 1'b1;
  end

  always_ff @(posedge i_mac_clk) begin
    if (load_abort) o_tx_tdata <= '0;
    else if (load_beat) begin
      o_tx_tdata   <= stamped;
      out_stream_r <= i_xf_beat.stream;
    end
  end

  // COMPLETED FRAMES
  // A MAC-domain reset takes no frame, so the count ignores it and a frame taken just before the
  // reset still reaches the core side. The core side's reset clears the count, and a frame that was
  // on the port when that reset was seen here is not counted, since the core has forgotten it.
  logic              stale_r;  // the frame on the port was loaded before a core reset
  logic              frame_done;
  logic [DONE_W-1:0] done_bin_r;
  logic [DONE_W-1:0] done_bin_nxt;

  assign frame_done   = complete && i_mac_rst_n && !stale_r;
  assign done_bin_nxt = done_bin_r + DONE_W'(frame_done);

  always_ff @(posedge i_mac_clk) begin
    if (i_core_rst) stale_r <= 1'b1;
    else if (!i_mac_rst_n || !o_tx_tvalid || (i_tx_tready && o_tx_tlast)) stale_r <= 1'b0;
  end

  always_ff @(posedge i_mac_clk) begin
    if (i_core_rst) begin
      done_bin_r  <= '0;
      o_done_gray <= '0;
    end else begin
      done_bin_r  <= done_bin_nxt;
      o_done_gray <= done_bin_nxt ^ (done_bin_nxt >> 1);
    end
  end

  // FIRST BEAT WAIT
  logic [WAIT_W-1:0] wait_r;  // MAC cycles the first beat has waited, held at the limit
  logic              wait_over;

  assign wait_over = o_tx_tvalid && !i_tx_tready && first_r && (wait_r == WAIT_W'(FIRST_WAIT_MAX));

  always_ff @(posedge i_mac_clk) begin
    if (!i_mac_rst_n) begin
      wait_r    <= '0;
      overdue_r <= 1'b0;
    end else begin
      if (load_ok) wait_r <= '0;
      else if (first_r && !wait_over) wait_r <= wait_r + 1'b1;

      if (load_ok) overdue_r <= 1'b0;
      else if (wait_over) overdue_r <= 1'b1;
    end
  end

  always_ff @(posedge i_mac_clk) begin
    if (!i_mac_rst_n || i_core_rst) discard_r <= 1'b0;
    else if (cut && !abort) discard_r <= 1'b1;
    else if (drop_beat && i_xf_beat.last) discard_r <= 1'b0;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_tx_hold :
  assert property (@(posedge i_mac_clk) disable iff (!i_mac_rst_n)
    o_tx_tvalid && !i_tx_tready |=> o_tx_tvalid &&
      $stable(
      {o_tx_tdata, o_tx_tkeep, o_tx_tlast, o_tx_tuser}
  ))
  else $error("gfh_egr_mac_side: beat changed before the MAC took it");

  a_stamp_placeholder :
  assert property (@(posedge i_mac_clk) disable iff (!i_mac_rst_n)
    load_beat && i_xf_beat.stamp |->
      (i_xf_beat.stamp_high ? i_xf_beat.data[8*HIGH_LANE+:8] : i_xf_beat.data[7:0]) == 8'h00)
  else $error("gfh_egr_mac_side: sequence ID byte not empty before stamping");

  a_quiet_after_reset :
  assert property (@(posedge i_mac_clk) $rose(i_mac_rst_n) |-> !o_tx_tvalid && !load_beat);

  a_user_at_last :
  assert property (@(posedge i_mac_clk) disable iff (!i_mac_rst_n)
    o_tx_tvalid && o_tx_tuser |-> o_tx_tlast);

  // The core side samples the Gray count faster than it can move, one step per frame.
  a_done_apart :
  assert property (@(posedge i_mac_clk) disable iff (i_core_rst) frame_done |=> !frame_done)
  else $error("gfh_egr_mac_side: frames completed in back-to-back cycles");

  a_done_stale :
  assert property (@(posedge i_mac_clk) disable iff (!i_mac_rst_n)
    stale_r && !i_core_rst && o_tx_tvalid |-> !load_beat || (o_tx_tlast && i_tx_tready))
  else $error("gfh_egr_mac_side: new frame loaded behind a beat from before the core reset");

  // The MAC keeps to its stall allowance once it has taken the first beat of a frame, which the
  // window guard covers.
  logic        taken_first_r;  // first beat taken, tlast not yet
  int unsigned stall_cycles;
  always_ff @(posedge i_mac_clk) begin
    if (!i_mac_rst_n) taken_first_r <= 1'b0;
    else if (o_tx_tvalid && i_tx_tready) taken_first_r <= !o_tx_tlast;
  end

  always_ff @(posedge i_mac_clk) begin
    if (!i_mac_rst_n || (o_tx_tvalid && i_tx_tready && o_tx_tlast)) stall_cycles <= 0;
    else if (taken_first_r && o_tx_tvalid && !i_tx_tready) stall_cycles <= stall_cycles + 1;
  end

  a_mac_stall :
  assert property (@(posedge i_mac_clk) disable iff (!i_mac_rst_n) stall_cycles <= MAC_STALL_MAX)
  else $error("gfh_egr_mac_side: MAC held tready low past %0d cycles in one frame", MAC_STALL_MAX);

  // Frame boundaries as read from the FIFO, kept apart from the load logic
  logic xf_in_frame_r;  // a frame has beats read from the FIFO, its last beat not yet
  logic cut_open_r;  // an ended frame still has beats in the FIFO
  always_ff @(posedge i_mac_clk) begin
    if (!i_mac_rst_n || i_core_rst) begin
      xf_in_frame_r <= 1'b0;
      cut_open_r    <= 1'b0;
    end else begin
      if (i_xf_valid && o_xf_ready) xf_in_frame_r <= !i_xf_beat.last;
      if (i_xf_valid && o_xf_ready && i_xf_beat.last) cut_open_r <= 1'b0;
      else if (o_tx_tvalid && o_tx_tuser && xf_in_frame_r) cut_open_r <= 1'b1;
    end
  end

  a_cut_quiet :
  assert property (@(posedge i_mac_clk) disable iff (!i_mac_rst_n)
    cut_open_r |-> !o_tx_tvalid || o_tx_tuser)
  else $error("gfh_egr_mac_side: beat of a frame presented after its abort beat");

  a_cut_in_frame :
  assert property (@(posedge i_mac_clk) disable iff (!i_mac_rst_n) cut |-> in_frame_r)
  else $error("gfh_egr_mac_side: cut of a frame that ends at its first beat");

  // Once started a frame has a beat on the port every cycle the MAC takes one, except around a
  // core reset, where the abort beat follows once the reset is seen here.
  int unsigned gap_age;
  always_ff @(posedge i_mac_clk) begin
    if (!i_mac_rst_n || i_core_rst) gap_age <= 0;
    else if (gap_age != 0) gap_age <= gap_age + 1;
    else if (in_frame_r && !o_tx_tvalid) gap_age <= 1;
  end

  a_no_underrun :
  assert property (@(posedge i_mac_clk) disable iff (!i_mac_rst_n) gap_age < 4)
  else $error("gfh_egr_mac_side: frame ran dry without a core reset");

  // A frame that completes without the error flag carries, in the ID byte of its beat 2, one
  // more than the last completed frame of its stream, and 0 first after a MAC-domain reset.
  logic [NSTREAM-1:0][SEQ_W-1:0] id_expect_r;
  logic [        3:0]            id_beat_r;  // beats of the frame on the port taken, saturating
  logic                          id_high_r;  // the ID byte is in lane 4
  logic [  SEQ_W-1:0]            id_seen_r;

  always_ff @(posedge i_mac_clk) begin
    if (load_beat && i_xf_beat.stamp) id_high_r <= i_xf_beat.stamp_high;
    if (!i_mac_rst_n) begin
      id_expect_r <= '0;
      id_beat_r   <= '0;
    end else if (o_tx_tvalid && i_tx_tready) begin
      id_beat_r <= o_tx_tlast ? '0 : id_beat_r + ((id_beat_r == '1) ? 4'd0 : 4'd1);
      if (id_beat_r == 4'(STAMP_BEAT)) begin
        id_seen_r <= id_high_r ? o_tx_tdata[8*HIGH_LANE+:8] : o_tx_tdata[7:0];
      end
      if (o_tx_tlast && !o_tx_tuser) id_expect_r[out_stream_r] <= id_expect_r[out_stream_r] + 1'b1;
    end
  end

  a_id_consecutive :
  assert property (@(posedge i_mac_clk) disable iff (!i_mac_rst_n)
    o_tx_tvalid && i_tx_tready && o_tx_tlast && !o_tx_tuser |->
      (id_beat_r > 4'(STAMP_BEAT)) && (id_seen_r == id_expect_r[out_stream_r]))
  else
    $error(
        "gfh_egr_mac_side: ID %0d of stream %0d, expected %0d",
        id_seen_r,
        out_stream_r,
        id_expect_r[out_stream_r]
    );
`endif

endmodule
