// Flop-based clock-crossing FIFO with Gray pointers and a peer-reset handshake.
module gfh_async_fifo #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 16,
    localparam int unsigned ADDR_W = $clog2(DEPTH),
    localparam int unsigned PTR_W  = ADDR_W + 1
) (
    // WRITE SIDE
    input  logic             i_wr_clk,
    input  logic             i_wr_rst_n,
    input  logic             i_wr_valid,
    input  logic [WIDTH-1:0] i_wr_data,
    output logic             o_wr_ready,
    output logic             o_wr_peer_rst,
    output logic [ ADDR_W:0] o_wr_level,
    output logic [      1:0] o_wr_read_inc,

    // READ SIDE
    input  logic             i_rd_clk,
    input  logic             i_rd_rst_n,
    output logic             o_rd_valid,
    output logic [WIDTH-1:0] o_rd_data,
    input  logic             i_rd_ready,
    output logic             o_rd_peer_rst
);

  // A side that comes out of reset raises its request flag and keeps its pointer at zero.
  // The flag drops once the peer echoes it and the peer pointer is seen at zero, and the
  // side then waits for the echo to fall before it moves, so both pointers restart together.
  // Peer pointers pass one register more than the flags, so a pointer jump caused by a peer
  // reset is never used before the flag that announces it.

  function automatic logic [PTR_W-1:0] bin_to_gray(input logic [PTR_W-1:0] bin);
    bin_to_gray = bin ^ (bin >> 1);
  endfunction

  function automatic logic [PTR_W-1:0] gray_to_bin(input logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] bin;
    bin[PTR_W-1] = gray[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) bin[i] = bin[i+1] ^ gray[i];
    gray_to_bin = bin;
  endfunction

  // STORAGE
  logic [WIDTH-1:0] mem_r                                                    [DEPTH];

  // WRITE DOMAIN STATE
  logic [PTR_W-1:0] wr_bin_r;
  logic [PTR_W-1:0] wr_gray_r;
  logic             wr_req_r;  // own reset announced to the read side
  logic             wr_wait_r;  // waiting for the read side to drop its echo
  logic             wr_ack_r;  // echo of the read side request
  logic             wr_peer_req;  // read side request, synchronized
  logic             wr_peer_ack;  // read side echo, synchronized
  logic [PTR_W-1:0] wr_rd_gray_sync;
  logic [PTR_W-1:0] wr_rd_bin_r;  // read pointer, decoded in the extra stage
  logic [      1:0] wr_rd_bin_prev_r;
  logic             wr_hold;
  logic             wr_push;
  logic [PTR_W-1:0] wr_level;
  logic [PTR_W-1:0] wr_bin_nxt;

  // READ DOMAIN STATE
  logic [PTR_W-1:0] rd_bin_r;
  logic [PTR_W-1:0] rd_gray_r;
  logic             rd_req_r;
  logic             rd_wait_r;
  logic             rd_ack_r;
  logic             rd_peer_req;
  logic             rd_peer_ack;
  logic [PTR_W-1:0] rd_wr_gray_sync;
  logic [PTR_W-1:0] rd_wr_gray_r;
  logic             rd_hold;
  logic             rd_pop;
  logic [PTR_W-1:0] rd_bin_nxt;

  // WRITE SIDE CROSSINGS
  gfh_sync2 #(
      .RESET_VALUE(1'b0)
  ) u_wr_peer_req_sync (
      .i_clk  (i_wr_clk),
      .i_rst_n(i_wr_rst_n),
      .i_d    (rd_req_r),
      .o_q    (wr_peer_req)
  );

  gfh_sync2 #(
      .RESET_VALUE(1'b0)
  ) u_wr_peer_ack_sync (
      .i_clk  (i_wr_clk),
      .i_rst_n(i_wr_rst_n),
      .i_d    (rd_ack_r),
      .o_q    (wr_peer_ack)
  );

  gfh_sync2_bus #(
      .WIDTH(PTR_W)
  ) u_wr_rd_ptr_sync (
      .i_clk  (i_wr_clk),
      .i_rst_n(i_wr_rst_n),
      .i_d    (rd_gray_r),
      .o_q    (wr_rd_gray_sync)
  );

  // WRITE HANDSHAKE
  assign wr_hold = !i_wr_rst_n || wr_req_r || wr_wait_r || wr_peer_req;

  always_ff @(posedge i_wr_clk) begin
    if (!i_wr_rst_n) begin
      wr_req_r  <= 1'b1;
      wr_wait_r <= 1'b0;
      wr_ack_r  <= 1'b0;
    end else begin
      wr_ack_r <= wr_peer_req;
      if (wr_req_r && wr_peer_ack && (wr_rd_bin_r == '0)) begin
        wr_req_r  <= 1'b0;
        wr_wait_r <= 1'b1;
      end else if (wr_wait_r && !wr_peer_ack) begin
        wr_wait_r <= 1'b0;
      end
    end
  end

  // WRITE POINTER
  assign wr_level = wr_bin_r - wr_rd_bin_r;
  assign o_wr_ready = !wr_hold && (wr_level != PTR_W'(DEPTH));
  assign wr_push = i_wr_valid && o_wr_ready;
  assign wr_bin_nxt = wr_bin_r + PTR_W'(wr_push);

  always_ff @(posedge i_wr_clk) begin
    if (wr_hold) begin
      wr_bin_r  <= '0;
      wr_gray_r <= '0;
    end else begin
      wr_bin_r  <= wr_bin_nxt;
      wr_gray_r <= bin_to_gray(wr_bin_nxt);
    end
  end

  always_ff @(posedge i_wr_clk) begin
    if (!i_wr_rst_n) begin
      wr_rd_bin_r      <= '0;
      wr_rd_bin_prev_r <= '0;
    end else begin
      wr_rd_bin_r      <= gray_to_bin(wr_rd_gray_sync);
      wr_rd_bin_prev_r <= wr_rd_bin_r[1:0];
    end
  end

  always_ff @(posedge i_wr_clk) begin
    if (wr_push) mem_r[wr_bin_r[ADDR_W-1:0]] <= i_wr_data;
  end

  // WRITE STATUS
  logic [1:0] wr_read_delta;  // at most three entries between two samples
  assign wr_read_delta = wr_rd_bin_r[1:0] - wr_rd_bin_prev_r[1:0];
  assign o_wr_level = wr_hold ? '0 : wr_level;
  assign o_wr_read_inc = wr_hold ? 2'd0 : wr_read_delta;
  assign o_wr_peer_rst = wr_peer_req;

  // READ SIDE CROSSINGS
  gfh_sync2 #(
      .RESET_VALUE(1'b0)
  ) u_rd_peer_req_sync (
      .i_clk  (i_rd_clk),
      .i_rst_n(i_rd_rst_n),
      .i_d    (wr_req_r),
      .o_q    (rd_peer_req)
  );

  gfh_sync2 #(
      .RESET_VALUE(1'b0)
  ) u_rd_peer_ack_sync (
      .i_clk  (i_rd_clk),
      .i_rst_n(i_rd_rst_n),
      .i_d    (wr_ack_r),
      .o_q    (rd_peer_ack)
  );

  gfh_sync2_bus #(
      .WIDTH(PTR_W)
  ) u_rd_wr_ptr_sync (
      .i_clk  (i_rd_clk),
      .i_rst_n(i_rd_rst_n),
      .i_d    (wr_gray_r),
      .o_q    (rd_wr_gray_sync)
  );

  // READ HANDSHAKE
  assign rd_hold = !i_rd_rst_n || rd_req_r || rd_wait_r || rd_peer_req;

  always_ff @(posedge i_rd_clk) begin
    if (!i_rd_rst_n) begin
      rd_req_r  <= 1'b1;
      rd_wait_r <= 1'b0;
      rd_ack_r  <= 1'b0;
    end else begin
      rd_ack_r <= rd_peer_req;
      if (rd_req_r && rd_peer_ack && (rd_wr_gray_r == '0)) begin
        rd_req_r  <= 1'b0;
        rd_wait_r <= 1'b1;
      end else if (rd_wait_r && !rd_peer_ack) begin
        rd_wait_r <= 1'b0;
      end
    end
  end

  // READ POINTER
  assign o_rd_valid = !rd_hold && (rd_gray_r != rd_wr_gray_r);
  assign rd_pop = o_rd_valid && i_rd_ready;
  assign rd_bin_nxt = rd_bin_r + PTR_W'(rd_pop);
  assign o_rd_data = mem_r[rd_bin_r[ADDR_W-1:0]];
  assign o_rd_peer_rst = rd_peer_req;

  always_ff @(posedge i_rd_clk) begin
    if (rd_hold) begin
      rd_bin_r  <= '0;
      rd_gray_r <= '0;
    end else begin
      rd_bin_r  <= rd_bin_nxt;
      rd_gray_r <= bin_to_gray(rd_bin_nxt);
    end
  end

  always_ff @(posedge i_rd_clk) begin
    if (!i_rd_rst_n) rd_wr_gray_r <= '0;
    else rd_wr_gray_r <= rd_wr_gray_sync;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 4 && (DEPTH & (DEPTH - 1)) == 0)
    else $error("gfh_async_fifo: DEPTH %0d must be a power of two of at least 4", DEPTH);
  end

  a_wr_level :
  assert property (@(posedge i_wr_clk) disable iff (wr_hold) wr_level <= PTR_W'(DEPTH))
  else $error("gfh_async_fifo: write level past depth");

  a_rd_level :
  assert property (@(posedge i_rd_clk) disable iff (rd_hold) (gray_to_bin(
      rd_wr_gray_r
  ) - rd_bin_r) <= PTR_W'(DEPTH))
  else $error("gfh_async_fifo: read pointer passed the write pointer");

  a_rd_hold_valid :
  assert property (@(posedge i_rd_clk) rd_hold |-> !o_rd_valid);

  a_wr_hold_ready :
  assert property (@(posedge i_wr_clk) wr_hold |-> !o_wr_ready);

  a_rd_stable :
  assert property (@(posedge i_rd_clk) disable iff (rd_hold)
    o_rd_valid && !i_rd_ready |=> o_rd_valid && $stable(
      o_rd_data
  ));
`endif

endmodule
