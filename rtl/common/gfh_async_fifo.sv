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

  // Each side announces its reset with a request flag and keeps its pointer at zero while the
  // flag is up. The peer holds its own pointer at zero while it sees the flag, and echoes it. The
  // flag drops at the end of the reset, or when the echo arrives if later, and the side moves at
  // once, since the peer stays at zero until it sees the flag fall.
  //
  // A flag rises only after the echo of the previous one has fallen, so an echo always answers the
  // current flag. A reset that meets the old echo freezes the pointer and raises the flag when the
  // echo falls. The flags, echoes and their synchronizers are not reset, so that the handshake runs
  // during a reset, and both domains must be reset together at power-up.
  //
  // After SETTLE_CYC cycles of its own reset a side has left the wait for an old echo in every
  // reachable state, so its flags are loaded with the in-reset state (flag up, no wait) for as long
  // as the reset lasts. This changes nothing in operation and lets the handshake settle from unknown
  // power-up values.
  //
  // A side's own reset zeroes its Gray pointer one cycle after the flag rises, and flags and echoes
  // are bounded at half a period of their launching clock, so a flag reaches the peer's first flop
  // ahead of the pointer jump it announces. Peer pointers pass one register more than the flags,
  // which covers a flag taken one edge late. An echo rises one cycle after the pointer behind it is
  // zero and is checked together with that pointer.

  function automatic logic [PTR_W-1:0] bin_to_gray(input logic [PTR_W-1:0] bin);
    bin_to_gray = bin ^ (bin >> 1);
  endfunction

  function automatic logic [PTR_W-1:0] gray_to_bin(input logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] bin;
    bin[PTR_W-1] = gray[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) bin[i] = bin[i+1] ^ gray[i];
    gray_to_bin = bin;
  endfunction

  localparam int unsigned SETTLE_CYC = 16;  // the power-up reset length

  // STORAGE
  logic [WIDTH-1:0] mem_r[DEPTH];

  // WRITE DOMAIN STATE
  logic [PTR_W-1:0] wr_bin_r;
  logic [PTR_W-1:0] wr_gray_r;
  logic wr_req_r;  // request flag to the read side
  logic wr_wait_r;  // flag dropped, echo still up
  logic wr_pend_r;  // reset met while waiting, raise the flag after the echo falls
  logic wr_ack_r;  // echo of the read side flag
  logic [SETTLE_CYC-1:0] wr_settle_r;  // ones shifted in during the reset
  logic wr_peer_req;  // read side flag, synchronized
  logic wr_peer_ack_sync;
  logic wr_peer_ack_r;  // read side echo, lined up with the read pointer
  logic [PTR_W-1:0] wr_rd_gray_sync;
  logic [PTR_W-1:0] wr_rd_bin_r;  // read pointer, decoded in the extra stage
  logic [1:0] wr_rd_bin_prev_r;
  logic wr_echo;
  logic wr_req_nxt;
  logic wr_wait_nxt;
  logic wr_pend_nxt;
  logic wr_open;
  logic wr_zero;
  logic wr_gray_zero;
  logic wr_push;
  logic [PTR_W-1:0] wr_level;
  logic [PTR_W-1:0] wr_bin_nxt;

  // READ DOMAIN STATE
  logic [PTR_W-1:0] rd_bin_r;
  logic [PTR_W-1:0] rd_gray_r;
  logic rd_req_r;
  logic rd_wait_r;
  logic rd_pend_r;
  logic rd_ack_r;
  logic [SETTLE_CYC-1:0] rd_settle_r;
  logic rd_peer_req;
  logic rd_peer_ack_sync;
  logic rd_peer_ack_r;
  logic [PTR_W-1:0] rd_wr_gray_sync;
  logic [PTR_W-1:0] rd_wr_gray_r;
  logic rd_echo;
  logic rd_req_nxt;
  logic rd_wait_nxt;
  logic rd_pend_nxt;
  logic rd_open;
  logic rd_zero;
  logic rd_gray_zero;
  logic rd_pop;
  logic [PTR_W-1:0] rd_bin_nxt;

  // WRITE SIDE CROSSINGS
  gfh_sync2 #(
      .RESET_VALUE(1'b0)
  ) u_wr_peer_req_sync (
      .i_clk  (i_wr_clk),
      .i_rst_n(1'b1),
      .i_d    (rd_req_r),
      .o_q    (wr_peer_req)
  );

  gfh_sync2 #(
      .RESET_VALUE(1'b0)
  ) u_wr_peer_ack_sync (
      .i_clk  (i_wr_clk),
      .i_rst_n(1'b1),
      .i_d    (rd_ack_r),
      .o_q    (wr_peer_ack_sync)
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
  // The read count of the first open cycle compares the pointer with its previous sample, so the
  // echo waits until both are zero. The pointer can arrive with the echo when its wires are slow.
  assign wr_echo = wr_peer_ack_r && (wr_rd_bin_r == '0) && (wr_rd_bin_prev_r == '0);

  always_comb begin
    wr_req_nxt  = 1'b0;
    wr_wait_nxt = 1'b0;
    wr_pend_nxt = 1'b0;
    if (wr_req_r) begin
      wr_req_nxt  = !i_wr_rst_n || !wr_echo;
      wr_wait_nxt = i_wr_rst_n && wr_echo;
    end else if (wr_wait_r) begin
      if (wr_peer_ack_r) begin
        wr_wait_nxt = 1'b1;
        wr_pend_nxt = wr_pend_r || !i_wr_rst_n;
      end else begin
        wr_req_nxt = wr_pend_r || !i_wr_rst_n;
      end
    end else begin
      wr_req_nxt = !i_wr_rst_n;
    end
  end

  // A reset acts through the next-state logic, and zeroes the pointer through the flag.
  always_ff @(posedge i_wr_clk) begin
    if (!i_wr_rst_n) wr_settle_r <= {wr_settle_r[SETTLE_CYC-2:0], 1'b1};
    else wr_settle_r <= '0;
  end

  always_ff @(posedge i_wr_clk) begin
    if (!i_wr_rst_n && &wr_settle_r) begin
      wr_req_r  <= 1'b1;
      wr_wait_r <= 1'b0;
      wr_pend_r <= 1'b0;
    end else begin
      wr_req_r  <= wr_req_nxt;
      wr_wait_r <= wr_wait_nxt;
      wr_pend_r <= wr_pend_nxt;
    end
    wr_ack_r      <= wr_peer_req && (wr_gray_r == '0);
    wr_peer_ack_r <= wr_peer_ack_sync;
  end

  // WRITE POINTER
  assign wr_open = i_wr_rst_n && !wr_peer_req && !wr_pend_r && (!wr_req_r || wr_echo);
  assign wr_zero = wr_req_nxt || wr_peer_req;
  assign wr_gray_zero = (wr_req_r && wr_req_nxt) || wr_peer_req;
  assign wr_level = wr_bin_r - wr_rd_bin_r;
  assign o_wr_ready = wr_open && (wr_level != PTR_W'(DEPTH));
  assign wr_push = i_wr_valid && o_wr_ready;
  assign wr_bin_nxt = wr_bin_r + PTR_W'(wr_push);

  // Nothing is written in the cycle the flag rises, so the held Gray value is that of wr_bin_r.
  always_ff @(posedge i_wr_clk) begin
    if (wr_zero) wr_bin_r <= '0;
    else wr_bin_r <= wr_bin_nxt;
    if (wr_gray_zero) wr_gray_r <= '0;
    else wr_gray_r <= bin_to_gray(wr_bin_nxt);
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
  assign o_wr_level = wr_open ? wr_level : '0;
  assign o_wr_read_inc = wr_open ? wr_read_delta : 2'd0;
  assign o_wr_peer_rst = wr_peer_req;

  // READ SIDE CROSSINGS
  gfh_sync2 #(
      .RESET_VALUE(1'b0)
  ) u_rd_peer_req_sync (
      .i_clk  (i_rd_clk),
      .i_rst_n(1'b1),
      .i_d    (wr_req_r),
      .o_q    (rd_peer_req)
  );

  gfh_sync2 #(
      .RESET_VALUE(1'b0)
  ) u_rd_peer_ack_sync (
      .i_clk  (i_rd_clk),
      .i_rst_n(1'b1),
      .i_d    (wr_ack_r),
      .o_q    (rd_peer_ack_sync)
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
  assign rd_echo = rd_peer_ack_r && (rd_wr_gray_r == '0);

  always_comb begin
    rd_req_nxt  = 1'b0;
    rd_wait_nxt = 1'b0;
    rd_pend_nxt = 1'b0;
    if (rd_req_r) begin
      rd_req_nxt  = !i_rd_rst_n || !rd_echo;
      rd_wait_nxt = i_rd_rst_n && rd_echo;
    end else if (rd_wait_r) begin
      if (rd_peer_ack_r) begin
        rd_wait_nxt = 1'b1;
        rd_pend_nxt = rd_pend_r || !i_rd_rst_n;
      end else begin
        rd_req_nxt = rd_pend_r || !i_rd_rst_n;
      end
    end else begin
      rd_req_nxt = !i_rd_rst_n;
    end
  end

  always_ff @(posedge i_rd_clk) begin
    if (!i_rd_rst_n) rd_settle_r <= {rd_settle_r[SETTLE_CYC-2:0], 1'b1};
    else rd_settle_r <= '0;
  end

  always_ff @(posedge i_rd_clk) begin
    if (!i_rd_rst_n && &rd_settle_r) begin
      rd_req_r  <= 1'b1;
      rd_wait_r <= 1'b0;
      rd_pend_r <= 1'b0;
    end else begin
      rd_req_r  <= rd_req_nxt;
      rd_wait_r <= rd_wait_nxt;
      rd_pend_r <= rd_pend_nxt;
    end
    rd_ack_r      <= rd_peer_req && (rd_gray_r == '0);
    rd_peer_ack_r <= rd_peer_ack_sync;
  end

  // READ POINTER
  assign rd_open = i_rd_rst_n && !rd_peer_req && !rd_pend_r && (!rd_req_r || rd_echo);
  assign rd_zero = rd_req_nxt || rd_peer_req;
  assign rd_gray_zero = (rd_req_r && rd_req_nxt) || rd_peer_req;
  assign o_rd_valid = rd_open && (rd_gray_r != rd_wr_gray_r);
  assign rd_pop = o_rd_valid && i_rd_ready;
  assign rd_bin_nxt = rd_bin_r + PTR_W'(rd_pop);
  assign o_rd_data = mem_r[rd_bin_r[ADDR_W-1:0]];
  assign o_rd_peer_rst = rd_peer_req;

  // Nothing is read in the cycle the flag rises, so the held Gray value is that of rd_bin_r.
  always_ff @(posedge i_rd_clk) begin
    if (rd_zero) rd_bin_r <= '0;
    else rd_bin_r <= rd_bin_nxt;
    if (rd_gray_zero) rd_gray_r <= '0;
    else rd_gray_r <= bin_to_gray(rd_bin_nxt);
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
  assert property (@(posedge i_wr_clk) disable iff (!wr_open) wr_level <= PTR_W'(DEPTH))
  else $error("gfh_async_fifo: write level past depth");

  a_rd_level :
  assert property (@(posedge i_rd_clk) disable iff (!rd_open) (gray_to_bin(
      rd_wr_gray_r
  ) - rd_bin_r) <= PTR_W'(DEPTH))
  else $error("gfh_async_fifo: read pointer passed the write pointer");

  a_rd_hold_valid :
  assert property (@(posedge i_rd_clk) !rd_open |-> !o_rd_valid);

  a_wr_hold_ready :
  assert property (@(posedge i_wr_clk) !wr_open |-> !o_wr_ready);

  a_rd_stable :
  assert property (@(posedge i_rd_clk) disable iff (!rd_open)
    o_rd_valid && !i_rd_ready |=> o_rd_valid && $stable(
      o_rd_data
  ));

  // Out of the handshake the echo is down, so a new flag is never answered by an old echo, and
  // the pointer stays at zero while the flag is up.
  a_wr_idle_echo :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n)
    !wr_req_r && !wr_wait_r |-> !wr_peer_ack_r)
  else $error("gfh_async_fifo: write side idle with its echo up");

  a_rd_idle_echo :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n)
    !rd_req_r && !rd_wait_r |-> !rd_peer_ack_r)
  else $error("gfh_async_fifo: read side idle with its echo up");

  a_wr_req_zero :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n) wr_req_r |-> wr_bin_r == '0);

  a_rd_req_zero :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n) rd_req_r |-> rd_bin_r == '0);

  // The published pointer holds in the cycle its flag rises and is zero while the flag stays up.
  logic wr_gray_step;  // published pointer is that of wr_bin_r
  logic rd_gray_step;
  assign wr_gray_step = !wr_req_r && !wr_peer_req && (wr_gray_r == bin_to_gray(wr_bin_r));
  assign rd_gray_step = !rd_req_r && !rd_peer_req && (rd_gray_r == bin_to_gray(rd_bin_r));

  a_wr_gray_hold :
  assert property (@(posedge i_wr_clk) wr_gray_step ##1 wr_req_r |-> $stable(wr_gray_r))
  else $error("gfh_async_fifo: write pointer jumped with its flag");

  a_wr_gray_zero :
  assert property (@(posedge i_wr_clk) wr_req_r ##1 wr_req_r |-> wr_gray_r == '0)
  else $error("gfh_async_fifo: write pointer not zero under its flag");

  a_rd_gray_hold :
  assert property (@(posedge i_rd_clk) rd_gray_step ##1 rd_req_r |-> $stable(rd_gray_r))
  else $error("gfh_async_fifo: read pointer jumped with its flag");

  a_rd_gray_zero :
  assert property (@(posedge i_rd_clk) rd_req_r ##1 rd_req_r |-> rd_gray_r == '0)
  else $error("gfh_async_fifo: read pointer not zero under its flag");

  // A side whose echo arrived during its reset takes a transfer in the first cycle after it.
  a_wr_open_after_reset :
  assert property (@(posedge i_wr_clk)
    !i_wr_rst_n && wr_req_r && wr_echo ##1 i_wr_rst_n && !wr_peer_req |-> wr_open)
  else $error("gfh_async_fifo: write side closed after a reset that saw its echo");

  a_rd_open_after_reset :
  assert property (@(posedge i_rd_clk)
    !i_rd_rst_n && rd_req_r && rd_echo ##1 i_rd_rst_n && !rd_peer_req |-> rd_open)
  else $error("gfh_async_fifo: read side closed after a reset that saw its echo");
`endif

endmodule
