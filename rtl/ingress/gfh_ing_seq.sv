// Sequence-ID tracking per stream and plane (DL C-plane, DL U-plane, UL C-plane).
module gfh_ing_seq
  import gfh_pkg::*;
(
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_valid,   // accepted frame
    input logic [         1:0] i_plane,
    input logic [STREAM_W-1:0] i_stream,
    input logic [   SEQ_W-1:0] i_seq,

    output logic                o_gap_valid,
    output logic [         1:0] o_gap_plane,
    output logic [STREAM_W-1:0] o_gap_stream,
    output logic [   SEQ_W-1:0] o_gap          // IDs missing before this frame
);

  localparam int unsigned NPLANE = 3;
  localparam logic [1:0] PLANE_UL_C = 2'd2;

  logic [NPLANE-1:0][NSTREAM-1:0]            seen_r;
  logic [NPLANE-1:0][NSTREAM-1:0][SEQ_W-1:0] expected_r;

  logic                                      seen;
  logic [ SEQ_W-1:0]                         expected;
  logic [ SEQ_W-1:0]                         gap;

  assign seen = seen_r[i_plane][i_stream];
  assign expected = expected_r[i_plane][i_stream];
  assign gap = i_seq - expected;

  // The first frame of a stream after reset only sets the expectation.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r      <= '0;
      o_gap_valid <= 1'b0;
    end else begin
      o_gap_valid <= i_valid && seen && (gap != '0);
      if (i_valid) seen_r[i_plane][i_stream] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      expected_r[i_plane][i_stream] <= i_seq + 1'b1;
      o_gap_plane                   <= i_plane;
      o_gap_stream                  <= i_stream;
      o_gap                         <= gap;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_plane_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_plane <= PLANE_UL_C);
`endif

endmodule
