`timescale 1ps / 1fs

// WIRE AND FIRST FLOP OF ONE CROSSING
// Each bit of the source reaches the capturing domain after its own path delay. A transition that
// arrives within the aperture of a capturing edge is taken as its old or its new value there. In
// the worst case a flag or an echo takes its longest delay and is then held back for one more
// capturing edge, whatever the phase, and a pointer bit takes no delay and is taken early. The value
// for an edge is settled one aperture after it, which is early enough for the second flop at the
// next edge.
module tb_fifo_crossing #(
    parameter int unsigned WIDTH     = 1,
    parameter bit          POINTER   = 1'b0,
    parameter real         MAX_DELAY = 0.0,
    parameter real         APERTURE  = 20.0
) (
    input  logic             i_capture_clk,
    input  logic             i_capture_rst_n,  // reset of the synchronizer, clears its first flop
    input  logic [WIDTH-1:0] i_source,
    input  logic             i_worst,
    output logic [WIDTH-1:0] o_meta
);

  typedef struct {
    realtime arrival;
    logic    value;
    bit      held;
  } transition_t;

  transition_t      pending         [WIDTH][$];
  logic [WIDTH-1:0] launched;
  logic [WIDTH-1:0] on_wire;
  logic [WIDTH-1:0] captured;
  realtime          edge_time;
  realtime          arrival;
  logic             in_reset;
  int unsigned      late_count = 0;  // transitions held back at an edge that they reached
  int unsigned      early_count = 0;  // transitions taken at an edge that they reached

  // Two pointer bits one step apart must not meet in one aperture, or the value taken would not be
  // one of the Gray sequence. A pointer bit therefore stays two apertures inside its bound.
  localparam real LONGEST = POINTER ? MAX_DELAY - 2.0 * APERTURE : MAX_DELAY;

  function automatic realtime draw_delay();
    int unsigned pick;
    if (i_worst) return POINTER ? 0.0 : LONGEST;
    pick = $urandom_range(3);
    if (pick == 0) return 0.0;
    if (pick == 1) return LONGEST;
    return LONGEST * (real'($urandom) / 4294967296.0);
  endfunction

  initial begin
    launched = i_source;
    on_wire  = i_source;
  end

  // LAUNCH
  // One wire does not reorder its own transitions.
  always @(i_source) begin
    for (int b = 0; b < WIDTH; b++) begin
      if (i_source[b] !== launched[b]) begin
        arrival = $realtime + draw_delay();
        if (pending[b].size() != 0 && arrival < pending[b][$].arrival)
          arrival = pending[b][$].arrival;
        pending[b].push_back('{arrival: arrival, value: i_source[b], held: 1'b0});
      end
    end
    launched = i_source;
  end

  // CAPTURE
  always @(posedge i_capture_clk) begin
    edge_time = $realtime;
    in_reset  = !i_capture_rst_n;
    #(APERTURE);
    for (int b = 0; b < WIDTH; b++) begin
      while (pending[b].size() != 0 && pending[b][0].arrival < edge_time - APERTURE &&
             !(i_worst && !POINTER && !pending[b][0].held)) begin
        on_wire[b] = pending[b][0].value;
        void'(pending[b].pop_front());
      end
      captured[b] = on_wire[b];
      while (pending[b].size() != 0 && pending[b][0].arrival <= edge_time + APERTURE) begin
        if (i_worst && !POINTER && !pending[b][0].held) begin
          pending[b][0].held = 1'b1;
          late_count++;
          break;
        end
        if (!i_worst && pending[b][0].arrival >= edge_time - APERTURE && $urandom_range(1) == 0) begin
          late_count++;
          break;
        end
        if (pending[b][0].arrival > edge_time) early_count++;
        on_wire[b]  = pending[b][0].value;
        captured[b] = on_wire[b];
        void'(pending[b].pop_front());
      end
    end
    o_meta = in_reset ? '0 : captured;
  end

endmodule

// ONE CROSSING FIFO WITH ITS TRAFFIC, RESETS AND SCOREBOARD
module tb_fifo_lane #(
    parameter string NAME       = "ingress",
    parameter real   WR_PERIOD  = 2560.0,
    parameter real   RD_PERIOD  = 1627.604,
    parameter bit    MAC_WRITER = 1'b1,
    parameter int    RESETS     = 100         // per wire model, half of them on each side
) (
    input  logic i_wr_clk,
    input  logic i_rd_clk,
    output logic o_done
);

  localparam int unsigned WIDTH = 32;
  localparam int unsigned DEPTH = 16;
  localparam int unsigned PTR_W = $clog2(DEPTH) + 1;
  localparam real WR_SEES_READ_RESET = 2.0 * RD_PERIOD + 4.0 * WR_PERIOD;
  localparam real RD_SEES_WRITE_RESET = 2.0 * WR_PERIOD + 4.0 * RD_PERIOD;
  localparam real QUIET = 3.0 * RD_PERIOD + 5.0 * WR_PERIOD;  // every pointer step has crossed
  localparam int unsigned MAC_RESET_GAP = 16;  // MAC cycles between MAC-domain resets
  localparam int unsigned LONG_MAC_RESET = 8;
  localparam int unsigned OPEN_AFTER_LONG = 2;  // MAC edge of the beat of a frame in cycle 1
  localparam int unsigned OPEN_AFTER_SHORT = 14;  // MAC edge of the beat of a frame in cycle 13
  localparam int unsigned HUNG_CYCLES = 4000;
  localparam int unsigned DRAIN_CYCLES = 400;
  localparam int unsigned VALID_PERCENTS[4] = '{10, 40, 80, 100};  // offered load, 64-cycle spells
  localparam int unsigned READY_PERCENTS[4] = '{20, 60, 100, 100};

  typedef struct {
    bit      write_side;
    realtime start;
  } reset_t;

  // PORTS OF THE FIFO
  logic             wr_rst_n;
  logic             wr_valid;
  logic [WIDTH-1:0] wr_data;
  logic             wr_ready;
  logic             wr_peer_rst;
  logic [PTR_W-1:0] wr_level;
  logic [      1:0] wr_read_inc;
  logic             rd_rst_n;
  logic             rd_valid;
  logic [WIDTH-1:0] rd_data;
  logic             rd_ready;
  logic             rd_peer_rst;

  // STIMULUS CONTROL
  logic             mac_clk;
  logic             worst;
  bit               writing = 1'b0;
  int unsigned      valid_percent = 100;
  int unsigned      ready_percent = 100;
  string            mode = "power-up";

  // SCOREBOARD STATE
  realtime          write_time     [$];  // by word, word v at index v - 1
  int unsigned      write_interval [$];
  reset_t           resets         [$];
  int unsigned      written = 0;
  int unsigned      last_popped = 0;
  realtime          last_pop_time = 0.0;
  realtime          last_read_reset = -1.0e12;
  int unsigned      interval = 0;
  bit               was_closed = 1'b1;
  int unsigned      writes_in      [int unsigned];
  int unsigned      pops_in        [int unsigned];
  int unsigned      seen_in        [int unsigned];
  int unsigned      last_write_cycle = 0;
  int unsigned      wr_cycle = 0;
  int unsigned      rd_cycle = 0;
  bit               wr_in_reset = 1'b1;
  bit               rd_in_reset = 1'b1;
  int unsigned      wr_reset_cycles = 0;
  int unsigned      since_wr_reset = 0;
  int unsigned      since_rd_reset = 0;
  int unsigned      mac_gap = 0;
  int unsigned      open_at = 0;
  int unsigned      open_after_rd = 0;
  int unsigned      stuck_cycles = 0;
  int unsigned      resets_done[2];
  int unsigned      lost = 0;
  int unsigned      late_pops = 0;
  int unsigned      open_checks = 0;

  gfh_async_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_wr_clk     (i_wr_clk),
      .i_wr_rst_n   (wr_rst_n),
      .i_wr_valid   (wr_valid),
      .i_wr_data    (wr_data),
      .o_wr_ready   (wr_ready),
      .o_wr_peer_rst(wr_peer_rst),
      .o_wr_level   (wr_level),
      .o_wr_read_inc(wr_read_inc),
      .i_rd_clk     (i_rd_clk),
      .i_rd_rst_n   (rd_rst_n),
      .o_rd_valid   (rd_valid),
      .o_rd_data    (rd_data),
      .i_rd_ready   (rd_ready),
      .o_rd_peer_rst(rd_peer_rst)
  );

  assign mac_clk = MAC_WRITER ? i_wr_clk : i_rd_clk;

  function automatic string ns(realtime t);
    return $sformatf("%.3f ns", t / 1000.0);
  endfunction

  function automatic void fail(string reason);
    string last = "";
    if (resets.size() != 0)
      last = $sformatf(" (last reset: %s side at %s)", resets[$].write_side ? "write" : string'("read"),
                       ns(resets[$].start));
    $display("FAIL fifo: %s, %s: %s%s", NAME, mode, reason, last);
    $fatal(1);
  endfunction

  // CROSSINGS
  // Flags and echoes may take half a period of the clock that launches them, Gray pointer bits a
  // whole period.
  logic             rd_peer_req_meta;
  logic             wr_peer_ack_meta;
  logic             wr_peer_req_meta;
  logic             rd_peer_ack_meta;
  logic [PTR_W-1:0] rd_wr_ptr_meta;
  logic [PTR_W-1:0] wr_rd_ptr_meta;

  tb_fifo_crossing #(
      .MAX_DELAY(WR_PERIOD / 2.0)
  ) u_rd_peer_req_wire (
      .i_capture_clk  (i_rd_clk),
      .i_capture_rst_n(u_fifo.u_rd_peer_req_sync.i_rst_n),
      .i_source       (u_fifo.wr_req_r),
      .i_worst        (worst),
      .o_meta         (rd_peer_req_meta)
  );

  tb_fifo_crossing #(
      .MAX_DELAY(RD_PERIOD / 2.0)
  ) u_wr_peer_ack_wire (
      .i_capture_clk  (i_wr_clk),
      .i_capture_rst_n(u_fifo.u_wr_peer_ack_sync.i_rst_n),
      .i_source       (u_fifo.rd_ack_r),
      .i_worst        (worst),
      .o_meta         (wr_peer_ack_meta)
  );

  tb_fifo_crossing #(
      .MAX_DELAY(RD_PERIOD / 2.0)
  ) u_wr_peer_req_wire (
      .i_capture_clk  (i_wr_clk),
      .i_capture_rst_n(u_fifo.u_wr_peer_req_sync.i_rst_n),
      .i_source       (u_fifo.rd_req_r),
      .i_worst        (worst),
      .o_meta         (wr_peer_req_meta)
  );

  tb_fifo_crossing #(
      .MAX_DELAY(WR_PERIOD / 2.0)
  ) u_rd_peer_ack_wire (
      .i_capture_clk  (i_rd_clk),
      .i_capture_rst_n(u_fifo.u_rd_peer_ack_sync.i_rst_n),
      .i_source       (u_fifo.wr_ack_r),
      .i_worst        (worst),
      .o_meta         (rd_peer_ack_meta)
  );

  tb_fifo_crossing #(
      .WIDTH    (PTR_W),
      .POINTER  (1'b1),
      .MAX_DELAY(WR_PERIOD)
  ) u_rd_wr_ptr_wire (
      .i_capture_clk  (i_rd_clk),
      .i_capture_rst_n(u_fifo.u_rd_wr_ptr_sync.i_rst_n),
      .i_source       (u_fifo.wr_gray_r),
      .i_worst        (worst),
      .o_meta         (rd_wr_ptr_meta)
  );

  tb_fifo_crossing #(
      .WIDTH    (PTR_W),
      .POINTER  (1'b1),
      .MAX_DELAY(RD_PERIOD)
  ) u_wr_rd_ptr_wire (
      .i_capture_clk  (i_wr_clk),
      .i_capture_rst_n(u_fifo.u_wr_rd_ptr_sync.i_rst_n),
      .i_source       (u_fifo.rd_gray_r),
      .i_worst        (worst),
      .o_meta         (wr_rd_ptr_meta)
  );

  // The simulator takes the value of a force once, so every change is forced again.
  initial begin
    force u_fifo.u_rd_peer_req_sync.meta_r = rd_peer_req_meta;
    force u_fifo.u_wr_peer_ack_sync.meta_r = wr_peer_ack_meta;
    force u_fifo.u_wr_peer_req_sync.meta_r = wr_peer_req_meta;
    force u_fifo.u_rd_peer_ack_sync.meta_r = rd_peer_ack_meta;
    force u_fifo.u_rd_wr_ptr_sync.meta_r = rd_wr_ptr_meta;
    force u_fifo.u_wr_rd_ptr_sync.meta_r = wr_rd_ptr_meta;
  end

  always @(rd_peer_req_meta) force u_fifo.u_rd_peer_req_sync.meta_r = rd_peer_req_meta;
  always @(wr_peer_ack_meta) force u_fifo.u_wr_peer_ack_sync.meta_r = wr_peer_ack_meta;
  always @(wr_peer_req_meta) force u_fifo.u_wr_peer_req_sync.meta_r = wr_peer_req_meta;
  always @(rd_peer_ack_meta) force u_fifo.u_rd_peer_ack_sync.meta_r = rd_peer_ack_meta;
  always @(rd_wr_ptr_meta) force u_fifo.u_rd_wr_ptr_sync.meta_r = rd_wr_ptr_meta;
  always @(wr_rd_ptr_meta) force u_fifo.u_wr_rd_ptr_sync.meta_r = wr_rd_ptr_meta;

  // WRITER
  // Valid holds its word until it is taken, and stays up through a reset, so that a word is offered
  // in the first cycle after every reset.
  always @(posedge i_wr_clk) begin
    if (wr_cycle % 64 == 0) valid_percent <= VALID_PERCENTS[$urandom_range(3)];
    if (wr_valid && wr_ready && wr_rst_n) wr_data <= wr_data + 1;
    if (!wr_rst_n) wr_valid <= writing;
    else if (!wr_valid || wr_ready) wr_valid <= writing && $urandom_range(99) < valid_percent;
  end

  // READER
  always @(posedge i_rd_clk) begin
    if (rd_cycle % 64 == 0) ready_percent <= READY_PERCENTS[$urandom_range(3)];
    if (!rd_rst_n || !writing) rd_ready <= 1'b1;
    else rd_ready <= $urandom_range(99) < ready_percent;
  end

  // WRITE SIDE CHECKS
  always @(posedge i_wr_clk) begin
    wr_cycle++;

    // Resets and open intervals
    if (!wr_rst_n && !wr_in_reset) begin
      resets.push_back('{write_side: 1'b1, start: $realtime});
      wr_reset_cycles = 0;
    end
    if (!wr_rst_n) wr_reset_cycles++;
    if (wr_rst_n && wr_in_reset) begin
      since_wr_reset = 0;
      if (MAC_WRITER)
        open_at = (wr_reset_cycles >= LONG_MAC_RESET && mac_gap >= MAC_RESET_GAP) ?
            OPEN_AFTER_LONG : OPEN_AFTER_SHORT;
      mac_gap = 0;
    end
    wr_in_reset = !wr_rst_n;
    if (wr_rst_n) begin
      since_wr_reset++;
      mac_gap++;
    end
    if (!wr_rst_n || wr_peer_rst) begin
      was_closed = 1'b1;
    end else if (was_closed) begin
      was_closed = 1'b0;
      interval++;
    end

    // Words written
    if (wr_valid && wr_ready && wr_rst_n) begin
      if (wr_data != written + 1)
        fail($sformatf("writer offered word %0d after word %0d", wr_data, written));
      written++;
      write_time.push_back($realtime);
      write_interval.push_back(interval);
      writes_in[interval]++;
      last_write_cycle = wr_cycle;
    end
    if (wr_valid && !wr_ready) stuck_cycles++;
    else stuck_cycles = 0;
    if (stuck_cycles > HUNG_CYCLES)
      fail($sformatf("write side refused word %0d for %0d cycles", wr_data, stuck_cycles));

    // Reads reported to the write side
    if (wr_rst_n) seen_in[interval] += wr_read_inc;
    if (seen_in[interval] > pops_in[interval])
      fail($sformatf("write side counts %0d words taken in its open interval, reader took %0d",
                     seen_in[interval], pops_in[interval]));
    if (wr_rst_n && !wr_peer_rst && !was_closed && $realtime - last_pop_time > QUIET &&
        $realtime - last_read_reset > QUIET) begin
      if (seen_in[interval] != pops_in[interval])
        fail($sformatf("write side counts %0d words taken, reader took %0d, with no read since %s",
                       seen_in[interval], pops_in[interval], ns(last_pop_time)));
      if (wr_cycle - last_write_cycle > 2 &&
          int'(wr_level) != int'(writes_in[interval]) - int'(seen_in[interval]))
        fail($sformatf("level %0d with %0d words written and %0d taken", wr_level,
                       writes_in[interval], seen_in[interval]));
    end

    // Opening after a reset, the MAC-domain reset bounds of the interface specification
    if (MAC_WRITER && wr_rst_n && !rd_in_reset) begin
      if (open_at != 0 && since_wr_reset == open_at) begin
        open_checks++;
        if (!wr_ready && wr_level == 0)
          fail($sformatf("write side closed %0d MAC cycles after a MAC reset of %0d cycles",
                         open_at, wr_reset_cycles));
        open_at = 0;
      end
      since_rd_reset++;
      if (open_after_rd != 0 && since_rd_reset == open_after_rd) begin
        open_checks++;
        if (!wr_ready && wr_level == 0)
          fail($sformatf("write side closed %0d MAC cycles after a core reset", open_after_rd));
        open_after_rd = 0;
      end
    end
  end

  // READ SIDE CHECKS
  always @(posedge i_rd_clk) begin
    rd_cycle++;
    if (!rd_rst_n && !rd_in_reset) begin
      resets.push_back('{write_side: 1'b0, start: $realtime});
      last_read_reset = $realtime;
    end
    if (rd_rst_n && rd_in_reset) begin
      since_rd_reset = 0;
      open_after_rd  = OPEN_AFTER_SHORT;
    end
    rd_in_reset = !rd_rst_n;
    if (rd_valid && rd_ready && rd_rst_n) check_pop(rd_data);
  end

  // Every word handed on was written since the last reset of either side began, as far as the
  // reader can know of it, in order and once. Words are lost only across a reset.
  function automatic void check_pop(logic [WIDTH-1:0] word);
    realtime now = $realtime;
    realtime written_at;
    realtime skipped_at;
    bit covered;
    if (word == 0 || word > written)
      fail($sformatf("handed on word %0d at %s, never written (%0d written)", word, ns(now),
                     written));
    if (word <= last_popped)
      fail($sformatf("handed on stale word %0d at %s after word %0d", word, ns(now), last_popped));
    written_at = write_time[word-1];
    for (int i = resets.size() - 1; i >= 0; i--) begin
      if (resets[i].start < written_at) break;
      if (resets[i].write_side ? now > resets[i].start + RD_SEES_WRITE_RESET :
          now > resets[i].start)
        fail($sformatf("handed on word %0d at %s, written at %s before the %s reset at %s", word,
                       ns(now), ns(written_at), resets[i].write_side ? "write" : string'("read"),
                       ns(resets[i].start)));
    end
    if (word > last_popped + 1) begin
      skipped_at = write_time[word-2];
      covered = 1'b0;
      for (int i = resets.size() - 1; i >= 0 && !covered; i--) begin
        if (resets[i].start < written_at &&
            (resets[i].write_side ? resets[i].start > skipped_at :
             resets[i].start + WR_SEES_READ_RESET > skipped_at))
          covered = 1'b1;
        if (resets[i].start + WR_SEES_READ_RESET < skipped_at) break;
      end
      if (!covered)
        fail($sformatf("words %0d to %0d lost with no reset between, word %0d handed on at %s",
                       last_popped + 1, word - 1, word, ns(now)));
      lost += word - 1 - last_popped;
    end
    if (resets.size() != 0 && resets[$].write_side && written_at < resets[$].start) late_pops++;
    pops_in[write_interval[word-1]]++;
    last_popped   = word;
    last_pop_time = now;
  endfunction

  // RESETS
  // Each side alone, in mid-traffic, at a phase that the drift of the clocks moves on. A MAC-domain
  // reset is 8 to 24 MAC cycles, or 1 to 7 in one case in four, and starts at least 16 MAC cycles
  // after the end of the previous reset. A core reset is 1 to 24 core cycles.
  task automatic reset_side(bit write_side);
    bit mac_side = write_side == MAC_WRITER;
    int unsigned cycles;
    if (mac_side) cycles = $urandom_range(3) == 0 ? $urandom_range(7, 1) : $urandom_range(24, 8);
    else cycles = $urandom_range(24, 1);
    if (write_side) begin
      @(posedge i_wr_clk);
      wr_rst_n <= 1'b0;
      repeat (cycles) @(posedge i_wr_clk);
      wr_rst_n <= 1'b1;
    end else begin
      @(posedge i_rd_clk);
      rd_rst_n <= 1'b0;
      repeat (cycles) @(posedge i_rd_clk);
      rd_rst_n <= 1'b1;
    end
    resets_done[write_side]++;
  endtask

  task automatic traffic_and_resets(int unsigned count);
    for (int r = 0; r < count; r++) begin
      if ($urandom_range(9) == 0) repeat (MAC_RESET_GAP) @(posedge mac_clk);
      else repeat ($urandom_range(600, 60)) @(posedge i_wr_clk);
      reset_side(r % 2 == 0);
    end
    repeat (400) @(posedge i_wr_clk);
  endtask

  // SEQUENCE
  initial begin
    o_done   = 1'b0;
    worst    = 1'b1;
    wr_rst_n = 1'b0;
    rd_rst_n = 1'b0;
    wr_valid = 1'b0;
    wr_data  = 1;
    rd_ready = 1'b1;
    resets_done = '{0, 0};

    // Both sides together at power-up, at least 16 cycles of each clock
    repeat (24) @(posedge mac_clk);
    fork
      begin
        @(posedge i_wr_clk);
        wr_rst_n <= 1'b1;
      end
      begin
        @(posedge i_rd_clk);
        rd_rst_n <= 1'b1;
      end
    join
    writing = 1'b1;

    mode = "worst-case wires";
    traffic_and_resets(RESETS);
    $display("fifo: %s, %s: %0d write and %0d read resets, %0d words, %0d lost, %0d late",
             NAME, mode, resets_done[1], resets_done[0], written, lost, late_pops);

    worst = 1'b0;
    mode  = "random wires";
    traffic_and_resets(RESETS);

    // Drain, then every word written since the last reset must have been handed on
    mode = "drain";
    writing = 1'b0;
    repeat (DRAIN_CYCLES) @(posedge i_rd_clk);
    if (last_popped != written)
      fail($sformatf("words %0d to %0d not handed on", last_popped + 1, written));
    if (MAC_WRITER && open_checks == 0) fail("no opening after a reset checked");
    $display("fifo: %s: %0d write and %0d read resets, %0d words, %0d lost, %0d late, %0d opening checks",
             NAME, resets_done[1], resets_done[0], written, lost, late_pops, open_checks);
    $display("fifo: %s: flags taken late %0d, echoes taken late %0d, pointer bits taken early %0d",
             NAME, u_rd_peer_req_wire.late_count + u_wr_peer_req_wire.late_count,
             u_rd_peer_ack_wire.late_count + u_wr_peer_ack_wire.late_count,
             u_rd_wr_ptr_wire.early_count + u_wr_rd_ptr_wire.early_count);
    o_done = 1'b1;
  end

  // ASSERTIONS
  // A side refuses transfers in its own reset, and from the second cycle of its peer's flag, and
  // reports nothing while closed.
  assert property (@(posedge i_wr_clk) !wr_rst_n |-> !wr_ready)
  else fail("o_wr_ready high in the write reset");

  assert property (@(posedge i_rd_clk) !rd_rst_n |-> !rd_valid)
  else fail("o_rd_valid high in the read reset");

  assert property (@(posedge i_wr_clk) $past(wr_peer_rst) && wr_peer_rst |-> !wr_ready)
  else fail("o_wr_ready high under the read side's reset flag");

  assert property (@(posedge i_rd_clk) $past(rd_peer_rst) && rd_peer_rst |-> !rd_valid)
  else fail("o_rd_valid high under the write side's reset flag");

  assert property (@(posedge i_wr_clk) wr_level <= DEPTH)
  else fail($sformatf("o_wr_level %0d", wr_level));

  assert property (@(posedge i_wr_clk)
      $past(!wr_rst_n || wr_peer_rst) && (!wr_rst_n || wr_peer_rst) |->
      wr_level == 0 && wr_read_inc == 0)
  else fail($sformatf("o_wr_level %0d, o_wr_read_inc %0d while closed", wr_level, wr_read_inc));

endmodule

module tb_fifo;

  localparam real CORE_PERIOD = 1627.604;
  localparam real MAC_PERIOD = 2560.0;
  localparam int unsigned RESETS = 80;
  localparam longint unsigned WATCHDOG_CYCLES = 1_000_000;  // core cycles

  logic core_clk = 1'b0;
  logic mac_clk = 1'b0;
  logic ingress_done;
  logic egress_done;
  int seed = 1;
  longint unsigned cycle = 0;

  // CLOCKS
  // The MAC clock starts at a phase drawn from the seed, and the ratio of the periods moves it on.
  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    #(MAC_PERIOD * (real'($urandom) / 4294967296.0));
    forever #(MAC_PERIOD / 2.0) mac_clk = ~mac_clk;
  end

  always #(CORE_PERIOD / 2.0) core_clk = ~core_clk;

  // LANES
  // The ingress writes at the MAC clock and reads at the core clock, the egress the other way round.
  tb_fifo_lane #(
      .NAME      ("ingress"),
      .WR_PERIOD (MAC_PERIOD),
      .RD_PERIOD (CORE_PERIOD),
      .MAC_WRITER(1'b1),
      .RESETS    (RESETS)
  ) u_ingress (
      .i_wr_clk(mac_clk),
      .i_rd_clk(core_clk),
      .o_done  (ingress_done)
  );

  tb_fifo_lane #(
      .NAME      ("egress"),
      .WR_PERIOD (CORE_PERIOD),
      .RD_PERIOD (MAC_PERIOD),
      .MAC_WRITER(1'b0),
      .RESETS    (RESETS)
  ) u_egress (
      .i_wr_clk(core_clk),
      .i_rd_clk(mac_clk),
      .o_done  (egress_done)
  );

  always @(posedge core_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL fifo: watchdog after %0d core cycles", cycle);
      $fatal(1);
    end
    if (ingress_done && egress_done) begin
      $display("PASS fifo");
      $finish;
    end
  end

endmodule
