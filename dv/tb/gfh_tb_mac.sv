`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_mac
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;
(
    input  logic                  i_mac_clk,
    output logic                  o_mac_rst_n,
    // RX, towards the block
    output logic                  o_rx_tvalid,
    output logic [     MAC_W-1:0] o_rx_tdata,
    output logic [MAC_KEEP_W-1:0] o_rx_tkeep,
    output logic                  o_rx_tlast,
    output logic                  o_rx_tuser,
    // TX, from the block
    input  logic                  i_tx_tvalid,
    input  logic [     MAC_W-1:0] i_tx_tdata,
    input  logic [MAC_KEEP_W-1:0] i_tx_tkeep,
    input  logic                  i_tx_tlast,
    input  logic                  i_tx_tuser,
    output logic                  o_tx_tready
);

  localparam int STALL_50US = 19532;  // MAC cycles
  localparam int INFRAME_STALL_MAX = 256;

  // 25GbE line, 8 bytes per MAC cycle
  localparam int BEAT_BYTES = 8;
  localparam int MIN_FRAME_BYTES = 60;  // without FCS
  localparam int WIRE_OVERHEAD = 24;  // preamble 8, FCS 4, minimum gap 12

  // Bytes that a frame holds the line for
  function automatic int wire_bytes(int frame_bytes);
    /*verilator no_inline_task*/
    return (frame_bytes < MIN_FRAME_BYTES ? MIN_FRAME_BYTES : frame_bytes) + WIRE_OVERHEAD;
  endfunction

  // Line time owed in bytes after one MAC cycle that carried beat_bytes of a frame. Credit left
  // by an idle line is capped below one beat, as in a MAC that averages its gap over frames.
  function automatic int wire_owed_next(int owed, int beat_bytes);
    int next;
    /*verilator no_inline_task*/
    next = owed + beat_bytes - BEAT_BYTES;
    return next < 1 - BEAT_BYTES ? 1 - BEAT_BYTES : next;
  endfunction

  // RX STATE
  rx_frame rx_queue[$];
  rx_frame rx_current;
  int rx_pos;
  int rx_gap_count;
  int rx_sent;
  int rx_cut;
  int rx_bad_sent;
  int rx_beats;
  bit rx_wire_pacing = 1;  // 0 sends frames back to back with no idle cycle
  int rx_wire_owed;
  int rx_frame_beats;
  longint rx_wire_bytes;
  int reset_cycles_left = 16;
  bit reset_first_cycle;  // set for the first cycle after a MAC reset
  bit rx_in_reset;  // frames keep arriving during a MAC reset, which the block must drop
  int rx_mac_reset_frames;  // frames started during a MAC reset
  bit rx_reset_cycle;  // the block's MAC domain is in reset in the cycle being driven
  int mac_resets;
  int rx_core_reset_frames;
  bit core_release_armed;
  longint rx_after_release_cyc;
  int core_up_cycles;

  always @(posedge i_mac_clk) core_up_cycles <= (tb_top.rst_n !== 1'b1) ? 0 : core_up_cycles + 1;

  initial begin
    o_mac_rst_n = 1'b0;
    o_rx_tvalid = 1'b0;
    o_rx_tdata  = '0;
    o_rx_tkeep  = '0;
    o_rx_tlast  = 1'b0;
    o_rx_tuser  = 1'b0;
    o_tx_tready = 1'b1;
  end

  task automatic send(rx_frame frame);
    /*verilator no_inline_task*/
    rx_queue.push_back(frame);
  endtask

  function automatic bit rx_idle();
    /*verilator no_inline_task*/
    return rx_queue.size() == 0 && rx_current == null;
  endfunction

  task automatic wait_rx_idle();
    /*verilator no_inline_task*/
    while (!rx_idle()) @(posedge i_mac_clk);
  endtask

  // Holds the MAC domain in reset for a number of cycles; traffic resumes in the first cycle after
  task automatic reset_domain(int cycles);
    /*verilator no_inline_task*/
    reset_cycles_left = cycles;
    while (reset_cycles_left > 0) @(posedge i_mac_clk);
  endtask

  // RX DRIVER
  initial begin
    forever begin
      @(posedge i_mac_clk);
      rx_reset_cycle = reset_cycles_left > 0;
      if (reset_cycles_left > 0) begin
        reset_cycles_left--;
        o_mac_rst_n <= 1'b0;
        if (reset_cycles_left == 0) begin
          mac_resets++;
          tx_reset_seq();
        end
        if (!rx_in_reset) begin
          o_rx_tvalid <= 1'b0;
          o_rx_tlast  <= 1'b0;
          if (rx_current != null) begin
            rx_cut++;
            rx_current = null;
          end
          rx_gap_count = 0;
          rx_wire_owed = 0;
          continue;
        end
      end else begin
        o_mac_rst_n <= 1'b1;
      end
      if (rx_current == null && rx_queue.size() > 0) begin
        if (rx_queue[0].after_core_release && !(core_release_armed && tb_top.rst_n === 1'b1)) begin
          // held for the core reset to end
        end else if (rx_gap_count < rx_queue[0].gap || (rx_wire_pacing && rx_wire_owed > 0)) begin
          rx_gap_count++;
        end else begin
          rx_current = rx_queue.pop_front();
          rx_pos = 0;
          rx_gap_count = 0;
          rx_frame_beats = 0;
          if (rx_current.after_core_release) begin
            core_release_armed   = 0;
            rx_after_release_cyc = cyc_now();
          end
          // The MAC side drops frames that start while the core is in reset
          if (tb_top.rst_n !== 1'b1 || core_up_cycles < 16) begin
            rx_current.to_model = 0;
            rx_core_reset_frames++;
          end
          if (rx_reset_cycle) begin
            rx_current.to_model = 0;
            rx_mac_reset_frames++;
          end
        end
      end
      if (rx_current == null) begin
        rx_wire_owed = wire_owed_next(rx_wire_owed, 0);
        o_rx_tvalid <= 1'b0;
        o_rx_tlast  <= 1'b0;
        o_rx_tdata  <= MAC_W'($urandom());
        o_rx_tkeep  <= MAC_KEEP_W'($urandom());
        o_rx_tuser  <= 1'b0;
      end else begin
        logic [MAC_W-1:0] data;
        logic [MAC_KEEP_W-1:0] keep;
        bit last;
        data = '0;
        keep = '0;
        for (int b = 0; b < 8; b++) begin
          if (rx_pos + b < rx_current.data.size()) begin
            data[8*b+:8] = rx_current.data[rx_pos+b];
            keep[b] = 1'b1;
          end
        end
        last = (rx_pos + 8 >= rx_current.data.size());
        o_rx_tvalid <= 1'b1;
        o_rx_tdata  <= data;
        o_rx_tkeep  <= keep;
        o_rx_tlast  <= last;
        o_rx_tuser  <= last ? rx_current.mac_error : 1'($urandom());
        rx_beats++;
        rx_frame_beats++;
        rx_pos += 8;
        rx_wire_owed = wire_owed_next(rx_wire_owed, BEAT_BYTES);
        if (last) begin
          // The line stays busy for the padding, FCS, preamble and gap beyond the beats sent
          rx_wire_owed += wire_bytes(rx_current.data.size()) - BEAT_BYTES * rx_frame_beats;
          rx_wire_bytes += wire_bytes(rx_current.data.size());
          rx_current.last_cyc = cyc_now();
          rx_sent++;
          if (rx_current.mac_error) rx_bad_sent++;
          if (rx_current.to_model && !rx_current.mac_error) model_rx(rx_current);
          rx_current = null;
        end
      end
    end
  end

  function automatic void model_rx(rx_frame frame);
    byte unsigned buffer[M_FRAME_BYTES];
    int outcome;
    /*verilator no_inline_task*/
    foreach (frame.data[i]) buffer[i] = frame.data[i];
    outcome = gfh_dpi_rx_frame(buffer, frame.data.size(), now_at(frame.last_cyc));
    if (verbose > 1)
      tb_note($sformatf("mac rx frame %0d bytes outcome %0d", frame.data.size(), outcome));
  endfunction

  // TX SINK AND SCOREBOARD
  int tx_mode;  // 0 always ready, 1 stalls inside frames, 2 also 50 us stalls between frames
  int tx_between_stall_pct = 30;
  int tx_between_stall_cycles = STALL_50US;
  bit tx_in_frame;
  int tx_frame_low;
  int tx_stall_left;
  int tx_stall_quiet;  // MAC cycles since the last long stall ended
  int tx_inframe_burst_left;
  bit tx_wire_pacing = 1;  // 0 takes frames back to back at 8 bytes per cycle
  int tx_wire_owed;
  int tx_frame_beats;
  longint tx_wire_bytes;
  bytes_t tx_bytes;
  int tx_frames;
  int tx_error_frames;
  int tx_long_stalls;
  int tx_max_frame;
  int tx_seq_next[NSTREAM];
  bit tx_seq_started[NSTREAM];
  int tx_next_index[NSTREAM];
  int tx_skipped[NSTREAM];
  int tx_skipped_index[NSTREAM][$];  // model indices of the packets counted in tx_skipped
  int tx_skipped_flushed[NSTREAM];  // packets a step flushed that a later frame passed over
  int tx_sent[NSTREAM];
  bit tx_check_model = 1;
  bit tx_collect;  // faults of the model checks go to tx_faults and the run goes on
  string tx_faults;
  int tx_late_frames;
  int tx_jumbo_frames;
  int tx_sent_flushed;
  longint tx_sym_last_cyc[int];  // per uplink symbol, the core cycle its last frame ended
  int tx_last_sym = -1;  // symbol of the last UL frame, for the deadline order
  bit tx_hold;  // tready low while a test holds it
  longint tx_first_lo;  // cycles that bound the presentation of the first beat
  longint tx_first_hi;
  bit tx_first_wait;
  tx_record_t tx_log[$];  // completed UL frames, kept while tx_log_on
  bit tx_log_on;

  // +mac_back_to_back turns the line spacing off for a whole run
  initial begin
    if ($test$plusargs("mac_back_to_back")) begin
      rx_wire_pacing = 0;
      tx_wire_pacing = 0;
    end
  end

  // Burst bound at the MAC port
  real bucket_level;  // bytes above the shaper's long-term rate
  real bucket_peak;
  longint last_beat_ps;
  longint window_ps[$];
  int window_bytes[$];
  int window_sum;
  int window_peak;
  int wire_window_bytes[$];  // the same beats with each frame's line overhead at its tlast
  int wire_window_sum;
  int wire_window_peak;

  function automatic void tx_reset_seq();
    /*verilator no_inline_task*/
    for (int s = 0; s < NSTREAM; s++) begin
      tx_seq_next[s] = 0;
      tx_seq_started[s] = 0;
    end
  endfunction

  // The bound is on tkeep bytes, as the shaper counts them. Line bytes are only reported.
  function automatic void burst_check(int bytes, int line_bytes);
    longint t;
    real rate_bytes_per_ps;
    real allowed;
    /*verilator no_inline_task*/
    t = longint'($time);
    rate_bytes_per_ps = real'(rate_mbps) * 1.0e6 / 8.0 / 1.0e12;
    bucket_level -= rate_bytes_per_ps * real'(t - last_beat_ps);
    if (bucket_level < 0.0) bucket_level = 0.0;
    bucket_level += real'(bytes);
    last_beat_ps = t;
    if (bucket_level > bucket_peak) bucket_peak = bucket_level;
    if (bucket_level > real'(bucket_bytes) + 0.5)
      tb_fail($sformatf(
              "MAC TX burst bound broken: %0.1f bytes over rate x interval, bucket %0d",
              bucket_level,
              bucket_bytes
              ));
    window_ps.push_back(t);
    window_bytes.push_back(bytes);
    wire_window_bytes.push_back(line_bytes);
    window_sum += bytes;
    wire_window_sum += line_bytes;
    while (window_ps.size() > 0 && window_ps[0] <= t - 2_000_000) begin
      window_sum -= window_bytes.pop_front();
      wire_window_sum -= wire_window_bytes.pop_front();
      void'(window_ps.pop_front());
    end
    if (window_sum > window_peak) window_peak = window_sum;
    if (wire_window_sum > wire_window_peak) wire_window_peak = wire_window_sum;
    allowed = rate_bytes_per_ps * 2.0e6 + real'(bucket_bytes);
    if (real'(window_sum) > allowed)
      tb_fail($sformatf("MAC TX sent %0d bytes in 2 us, bound %0.0f", window_sum, allowed));
  endfunction

  // TREADY AND TX SINK
  // One process takes the beat and then picks tready for the next cycle, so the pacing and the
  // long stall after a tlast start in the cycle right after it.
  initial begin
    tx_reset_seq();
    forever begin
      @(posedge i_mac_clk);
      if (o_mac_rst_n !== 1'b1) begin
        tx_bytes = {};
        tx_in_frame = 0;
        tx_first_wait = 0;
        tx_wire_owed = 0;
        tx_frame_beats = 0;
        tx_ready_next();
        continue;
      end
      // The beat sampled here was presented from the MAC edge before
      if (i_tx_tvalid === 1'b1 && !tx_in_frame && !tx_first_wait) begin
        tx_first_lo   = cyc_at_ps(longint'($time) - MAC_PERIOD_PS);
        tx_first_hi   = cyc_now();
        tx_first_wait = 1;
      end
      if (i_tx_tvalid === 1'b1 && o_tx_tready === 1'b1) begin
        tx_first_wait = 0;
        tx_beat();
        tx_wire_owed = wire_owed_next(tx_wire_owed, BEAT_BYTES);
      end else begin
        tx_wire_owed = wire_owed_next(tx_wire_owed, 0);
      end
      tx_ready_next();
    end
  end

  function automatic void tx_ready_next();
    /*verilator no_inline_task*/
    if (tx_stall_left > 0) tx_stall_quiet = 0;
    else tx_stall_quiet++;
    if (tx_hold) begin
      o_tx_tready <= 1'b0;
    end else if (tx_stall_left > 0) begin
      tx_stall_left--;
      o_tx_tready <= 1'b0;
    end else if (!tx_in_frame && tx_wire_pacing && tx_wire_owed > 0) begin
      o_tx_tready <= 1'b0;
    end else if (tx_mode >= 1 && tx_in_frame && tx_frame_low < INFRAME_STALL_MAX - 8 &&
                 (tx_inframe_burst_left > 0 || $urandom_range(
            99, 0
        ) < 3)) begin
      if (tx_inframe_burst_left == 0) tx_inframe_burst_left = int'($urandom_range(8, 1));
      tx_inframe_burst_left--;
      tx_frame_low++;
      o_tx_tready <= 1'b0;
    end else begin
      o_tx_tready <= 1'b1;
    end
  endfunction

  function automatic void tx_beat();
    int keep_bytes;
    int line_bytes;
    /*verilator no_inline_task*/
    if ($isunknown({i_tx_tdata, i_tx_tkeep, i_tx_tlast, i_tx_tuser}))
      tb_fail("MAC TX beat with unknown bits");
    keep_bytes = 0;
    for (int b = 0; b < 8; b++) begin
      if (i_tx_tkeep[b]) begin
        tx_bytes.push_back(i_tx_tdata[8*b+:8]);
        keep_bytes++;
      end
    end
    if (!i_tx_tlast && i_tx_tkeep != 8'hFF) tb_fail("MAC TX tkeep not all ones before tlast");
    tx_frame_beats++;
    line_bytes = keep_bytes;
    if (i_tx_tlast) begin
      // A frame cut with tuser still held the line for its bytes
      line_bytes += wire_bytes(tx_bytes.size()) - tx_bytes.size();
      tx_wire_owed += wire_bytes(tx_bytes.size()) - BEAT_BYTES * tx_frame_beats;
      tx_wire_bytes += wire_bytes(tx_bytes.size());
      tx_frame_beats = 0;
    end
    burst_check(keep_bytes, line_bytes);
    tx_in_frame = !i_tx_tlast;
    if (i_tx_tlast) begin
      tx_frame_low = 0;
      tx_inframe_burst_left = 0;
      if (i_tx_tuser) begin
        tx_error_frames++;
      end else begin
        tx_frame_done(tx_bytes);
      end
      tx_bytes = {};
      if (tx_mode == 2 && $urandom_range(99, 0) < tx_between_stall_pct) begin
        tx_stall_left = tx_between_stall_cycles;
        tx_long_stalls++;
      end
    end
  endfunction

  // Restarts the burst check with another bucket, for the intervals that begin now
  function automatic void burst_restart(int unsigned bucket);
    /*verilator no_inline_task*/
    bucket_bytes = bucket;
    bucket_level = 0.0;
    last_beat_ps = longint'($time);
    window_ps = {};
    window_bytes = {};
    wire_window_bytes = {};
    window_sum = 0;
    wire_window_sum = 0;
  endfunction

  // Totals for the log
  final begin
    $display(
        "mac: RX %0d frames, %0d line bytes; TX %0d frames, %0d line bytes, largest 2 us window %0d tkeep bytes, %0d line bytes",
        rx_sent, rx_wire_bytes, tx_frames + tx_error_frames, tx_wire_bytes, window_peak,
        wire_window_peak);
  end

  // Waits until no long stall is on and the last one ended a number of MAC cycles ago
  task automatic wait_tx_stall_clear(int cycles);
    /*verilator no_inline_task*/
    while (tx_stall_left > 0 || tx_stall_quiet < cycles) @(posedge i_mac_clk);
  endtask

  // The model's packet list restarts with a core reset
  function automatic void core_reset_seen();
    /*verilator no_inline_task*/
    for (int s = 0; s < NSTREAM; s++) begin
      tx_next_index[s] = 0;
      tx_skipped[s] = 0;
      tx_skipped_index[s].delete();
      tx_skipped_flushed[s] = 0;
    end
    tx_last_sym = -1;
  endfunction

  function automatic void tx_fail(string reason);
    /*verilator no_inline_task*/
    if (tx_collect) tx_faults = {tx_faults, "\n  ", reason};
    else tb_fail(reason);
  endfunction

  function automatic void tx_frame_done(bytes_t frame);
    byte unsigned buffer[M_FRAME_BYTES];
    byte unsigned expected[M_FRAME_BYTES];
    bit [127:0] hdr_bits;
    msg_hdr_t hdr;
    int offset;
    int stream;
    int sym_idx;
    int index;
    int exp_len;
    int info;
    int e_sym;
    int e_sect;
    int e_start;
    int e_num;
    int e_width;
    int e_deadline;
    longint late;
    /*verilator no_inline_task*/
    tx_frames++;
    if (frame.size() > tx_max_frame) tx_max_frame = frame.size();
    if (frame.size() > 1600) tx_jumbo_frames++;
    if (frame.size() > M_FRAME_BYTES) tb_fail($sformatf("MAC TX frame of %0d bytes", frame.size()));
    foreach (frame[i]) buffer[i] = frame[i];
    if (gfh_dpi_frame_parse(buffer, frame.size(), hdr_bits, offset) < 0)
      tb_fail($sformatf("MAC TX frame of %0d bytes does not parse", frame.size()));
    hdr = msg_hdr_t'(hdr_bits);
    if (hdr.msg_type != MSG_UL_U)
      tb_fail($sformatf("MAC TX frame of message type %0d", hdr.msg_type));
    stream = int'(hdr.carrier) * NLAYER + int'(hdr.layer);

    // Sequence IDs
    if (int'(hdr.seq_id) != tx_seq_next[stream])
      tx_fail($sformatf(
              "stream %0d sequence ID %0d, expected %0d", stream, hdr.seq_id, tx_seq_next[stream]));
    tx_seq_next[stream] = (tx_seq_next[stream] + 1) % 256;
    tx_sent[stream]++;
    if (!tx_check_model) return;

    // Against the model
    sym_idx = int'(slot_of(hdr.frame, hdr.subframe, hdr.slot[0])) * 14 + int'(hdr.start_sym);

    // Deadline order across streams
    // Every packet of symbol n can be sent before any of n + 1, whose deadline is later, so no
    // frame may follow one of a later symbol. Capture only moves forward, also across time steps.
    if (tx_last_sym >= 0 && sym_wrap(sym_idx - tx_last_sym) >= NSYM / 2)
      tx_fail($sformatf(
              "stream %0d frame of symbol %0d left after a frame of symbol %0d",
              stream,
              sym_idx,
              tx_last_sym
              ));
    tx_last_sym = sym_idx;
    index = gfh_dpi_ul_find(stream, sym_idx, int'(hdr.section_id), int'(hdr.start_prb));
    if (index < 0) begin
      tx_fail($sformatf(
              "stream %0d sent a packet the model does not have: sym %0d section %0d prb %0d",
              stream,
              sym_idx,
              hdr.section_id,
              hdr.start_prb
              ));
      return;
    end
    if (index < tx_next_index[stream]) begin
      tx_fail($sformatf(
              "stream %0d packet %0d sent again or out of order (next %0d)",
              stream,
              index,
              tx_next_index[stream]
              ));
      return;
    end
    for (int k = tx_next_index[stream]; k < index; k++) begin
      info = gfh_dpi_ul_packet_info(stream, k, e_sym, e_sect, e_start, e_num, e_width, e_deadline);
      if (info == M_PKT_QUEUED) begin
        tx_skipped[stream]++;
        tx_skipped_index[stream].push_back(k);
      end
      else if (info == M_PKT_FLUSHED) tx_skipped_flushed[stream]++;
      if (info == M_PKT_QUEUED && tx_collect)
        tx_fail($sformatf("stream %0d packet %0d (symbol %0d, section %0d, PRB %0d+%0d) never sent",
                          stream, k, e_sym, e_sect, e_start, e_num));
    end
    tx_next_index[stream] = index + 1;
    info =
        gfh_dpi_ul_packet_info(stream, index, e_sym, e_sect, e_start, e_num, e_width, e_deadline);
    if (info == M_PKT_OVERSIZE)
      tx_fail($sformatf(
              "stream %0d sent packet %0d, whose %0d-byte frame the model dropped as larger than the bucket",
              stream,
              index,
              gfh_dpi_ul_packet_length(
                  stream, index
              )
              ));
    if (info == M_PKT_FLUSHED) begin
      tx_sent_flushed++;
      tb_info($sformatf("stream %0d sent packet %0d that was queued at a time step", stream, index
              ));
    end
    exp_len = gfh_dpi_ul_packet_frame(stream, index, int'(hdr.seq_id), expected);
    if (exp_len < 0) begin
      tx_fail($sformatf("stream %0d packet %0d sent before the model captured it", stream, index));
      return;
    end
    if (exp_len != frame.size()) begin
      tx_fail($sformatf(
              "stream %0d packet %0d: %0d bytes, model %0d", stream, index, frame.size(), exp_len));
      return;
    end
    for (int i = 0; i < exp_len; i++) begin
      if (expected[i] != frame[i]) begin
        int wrong;
        bytes_t model_bytes;
        wrong = 0;
        for (int k = 0; k < exp_len; k++) begin
          model_bytes.push_back(expected[k]);
          if (expected[k] != frame[k]) wrong++;
        end
        tx_fail($sformatf(
                {
                  "stream %0d packet %0d (symbol %0d, PRB %0d+%0d): %0d of %0d bytes differ, ",
                  "first at byte %0d; sent %s, model %s"
                },
                stream,
                index,
                e_sym,
                e_start,
                e_num,
                wrong,
                exp_len,
                i,
                hex_bytes(
                    frame, i, 16
                ),
                hex_bytes(
                    model_bytes, i, 16
                )
                ));
        break;
      end
    end

    // Window at the MAC port, the last byte leaving now, in the time the frame was released in
    late = window_excess(tx_first_lo, tx_first_hi, cyc_now(), e_deadline);
    tx_sym_last_cyc[sym_idx] = cyc_now();
    if (tx_log_on)
      tx_log.push_back('{stream: stream, index: index, seq: int'(hdr.seq_id),
                       flushed: info == 1, first_lo: tx_first_lo, first_hi: tx_first_hi,
                       done_cyc: cyc_now(), deadline: e_deadline});
    if (late > 0) begin
      tx_late_frames++;
      tx_fail($sformatf(
              "stream %0d packet %0d left %0d cycles after its deadline", stream, index, late));
    end
  endfunction

endmodule
