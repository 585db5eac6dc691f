// MAC-domain transmit side with sequence ID stamping and the abort beat for a core reset.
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
    input  logic                  i_tx_tready
);

  localparam int unsigned HIGH_LANE = 4;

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
  // port has been taken, so the port never changes a beat that the MAC has not accepted.
  logic                  in_frame_r;  // a frame has started and its last beat is not loaded
  logic                  load_ok;
  logic                  abort;
  logic                  load_beat;
  logic                  load_abort;
  logic [     MAC_W-1:0] stamped;
  logic [MAC_KEEP_W-1:0] keep;

  assign load_ok    = !o_tx_tvalid || i_tx_tready;
  assign abort      = i_core_rst && in_frame_r;
  assign o_xf_ready = load_ok && !abort;
  assign load_beat  = i_xf_valid && o_xf_ready;
  assign load_abort = load_ok && abort;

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
    end else begin
      if (load_abort) begin
        o_tx_tvalid <= 1'b1;
        o_tx_tkeep  <= '1;
        o_tx_tlast  <= 1'b1;
        o_tx_tuser  <= 1'b1;
        in_frame_r  <= 1'b0;
      end else if (load_beat) begin
        o_tx_tvalid <= 1'b1;
        o_tx_tkeep  <= keep;
        o_tx_tlast  <= i_xf_beat.last;
        o_tx_tuser  <= 1'b0;
        in_frame_r  <= !i_xf_beat.last;
      end else if (i_tx_tready) begin
        o_tx_tvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_mac_clk) begin
    if (load_abort) o_tx_tdata <= '0;
    else if (load_beat) begin
      o_tx_tdata   <= stamped;
      out_stream_r <= i_xf_beat.stream;
    end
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

  // The MAC keeps to its stall allowance inside a frame, which the window guard covers.
  int unsigned stall_cycles;
  always_ff @(posedge i_mac_clk) begin
    if (!i_mac_rst_n || (o_tx_tvalid && i_tx_tready && o_tx_tlast)) stall_cycles <= 0;
    else if (o_tx_tvalid && !i_tx_tready) stall_cycles <= stall_cycles + 1;
  end

  a_mac_stall :
  assert property (@(posedge i_mac_clk) disable iff (!i_mac_rst_n) stall_cycles <= MAC_STALL_MAX)
  else $error("gfh_egr_mac_side: MAC held tready low past %0d cycles in one frame", MAC_STALL_MAX);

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
`endif

endmodule
