`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
package gfh_tb_pkg;
  import gfh_pkg::*;
  import gfh_model_pkg::*;

  // CLOCKS
  localparam longint CORE_PERIOD_PS = 1628;
  localparam longint MAC_PERIOD_PS = 2560;
  localparam longint P = 64'(PERIOD_CYC);

  // Phase of the PPS edge inside a core cycle is not defined by an asynchronous input, so strobe
  // and register time checks allow one cycle either way.
  localparam int TIME_TOL = 1;

  // Longest time PREADY stays low in the access phase of any APB access, from the register map's
  // section "Access"
  localparam int APB_PREADY_LOW_MAX = 29;

  localparam int UL_OPEN_MAX_NS = 463803;  // 284,960 cycles, the largest the UL_OPEN rule allows

  typedef byte unsigned bytes_t[$];
  typedef bit [BEAT_W-1:0] beat_t;

  // RUN STATE
  string test_name = "unknown";
  int unsigned seed = 1;
  longint watchdog_cycles = 2_000_000;
  int verbose = 0;

  function automatic void tb_fail(string reason);
    /*verilator no_inline_task*/
    $display("FAIL %s: %s", test_name, reason);
    $fatal(1);
  endfunction

  // Core cycle in progress at a time
  function automatic longint cyc_at_ps(longint t);
    /*verilator no_inline_task*/
    if (t < CORE_PERIOD_PS / 2) return 0;
    return (t - CORE_PERIOD_PS / 2) / CORE_PERIOD_PS;
  endfunction

  // Core cycle in progress; a process woken by a core edge drives this cycle and samples the last one
  function automatic longint cyc_now();
    /*verilator no_inline_task*/
    return cyc_at_ps(longint'($time));
  endfunction

  // PRBs per UL packet by the table of the interface specification, section "Packets"
  function automatic int spec_k(bit jumbo_mtu, int width);
    int k_small[9] = '{59, 53, 47, 43, 40, 37, 34, 32, 30};
    int k_jumbo[9] = '{273, 273, 273, 264, 242, 224, 208, 195, 187};
    /*verilator no_inline_task*/
    return jumbo_mtu ? k_jumbo[width-8] : k_small[width-8];
  endfunction

  // A per-layer list written for four layers, cut to the layers of the build
  typedef int layer_list_t[NLAYER];

  function automatic layer_list_t first_layers(int full[4]);
    layer_list_t list;
    /*verilator no_inline_task*/
    for (int l = 0; l < NLAYER; l++) list[l] = full[l];
    return list;
  endfunction

  function automatic void tb_note(string msg);
    /*verilator no_inline_task*/
    if (verbose > 0) $display("[%0d] %s", cyc_now(), msg);
  endfunction

  function automatic void tb_info(string msg);
    /*verilator no_inline_task*/
    $display("[%0d] %s", cyc_now(), msg);
  endfunction

  // TIME MAPPING OF THE TESTBENCH
  // The position loaded by the last PPS, and the cycle of its edge.
  bit tb_locked;
  longint ref_cyc;
  longint ref_pos;
  int expected_steps;

  function automatic longint pmod(longint value);
    longint r;
    /*verilator no_inline_task*/
    r = value % P;
    if (r < 0) r += P;
    return r;
  endfunction

  function automatic int unsigned now_at(longint cyc);
    /*verilator no_inline_task*/
    return int'(pmod(ref_pos + cyc - ref_cyc));
  endfunction

  function automatic int unsigned now_tb();
    /*verilator no_inline_task*/
    return now_at(cyc_now());
  endfunction

  // First cycle at or after from in which now equals pos
  function automatic longint cyc_of(longint pos, longint from);
    /*verilator no_inline_task*/
    return from + pmod(pos - longint'(now_at(from)));
  endfunction

  // Signed distance a - b folded into [-P/2, P/2)
  function automatic longint tdiff(longint a, longint b);
    longint d;
    /*verilator no_inline_task*/
    d = pmod(a - b);
    if (d >= P / 2) d -= P;
    return d;
  endfunction

  // WINDOW AT THE MAC TX PORT ACROSS A TIME STEP
  // A frame keeps the time in which the egress store released it. One whose first beat is presented
  // on MAC TX before N, the first cycle of the stepped time, was released before the step, and one
  // whose first beat comes in N + UL_STEP_R or later was released after it. A frame between the two
  // passes if it is in time by either.
  localparam int UL_STEP_R = 430;  // core cycles, interface specification, "Time steps"

  // N after the PPS edge of a step. The block has taken i_tod by the end of its 2 us hold time,
  // so that bounds N until a test measures it.
  int step_n_min = 0;
  int step_n_max = 1229;

  // UL counters of the block and the model's figures that a step round changes
  typedef struct {
    longint sym_discard;
    longint step_discard;
    longint drops;
    int model_sym_discard;
    int model_flushed_unsent;
    int model_drops;
  } ul_tally_t;

  // DL counters of one stream and the DL section table that a step round changes
  typedef struct {
    longint missing;
    longint unscheduled;
    longint early;
    longint late;
    longint duplicate;
    longint rej_late;
    longint rej_overlap;
    longint rej_slot;
    longint underrun;
  } dl_counts_t;

  typedef struct {
    longint n_first;  // earliest and latest N
    longint n_last;
    longint old_cyc;  // time mapping before the step
    longint old_pos;
  } step_seen_t;

  step_seen_t steps_seen[$];

  function automatic void step_seen(longint edge_cyc, longint old_cyc, longint old_pos);
    /*verilator no_inline_task*/
    steps_seen.push_back('{edge_cyc + step_n_min, edge_cyc + step_n_max, old_cyc, old_pos});
    if (steps_seen.size() > 8) void'(steps_seen.pop_front());
  endfunction

  // Cycles a frame that completes in done_cyc is past its deadline, in the most favourable time it
  // may have been released in; first_lo and first_hi bound the cycle its first beat was presented.
  function automatic longint window_excess(longint first_lo, longint first_hi, longint done_cyc,
                                           longint deadline);
    longint best;
    longint excess;
    longint map_cyc;
    longint map_pos;
    bit found;
    int k;
    /*verilator no_inline_task*/
    k = steps_seen.size();
    found = 0;
    best = 0;
    // Mapping j holds after step j (1 to k) and before step j + 1
    for (int j = k; j >= 0; j--) begin
      if (j > 0 && first_hi < steps_seen[j-1].n_first) continue;
      if (j < k && first_lo >= steps_seen[j].n_last + UL_STEP_R) continue;
      if (j == k) begin
        map_cyc = ref_cyc;
        map_pos = ref_pos;
      end else begin
        map_cyc = steps_seen[j].old_cyc;
        map_pos = steps_seen[j].old_pos;
      end
      excess = tdiff(pmod(map_pos + done_cyc - map_cyc), deadline);
      if (!found || excess < best) best = excess;
      found = 1;
    end
    if (!found) best = tdiff(longint'(now_at(done_cyc)), deadline);
    return best;
  endfunction

  function automatic int unsigned tadd(longint a, longint b);
    /*verilator no_inline_task*/
    return int'(pmod(a + b));
  endfunction

  function automatic int unsigned ns2cyc(int unsigned ns);
    /*verilator no_inline_task*/
    return int'((longint'(ns) * 384) / 625);
  endfunction

  // Position loaded for a ToD
  function automatic longint tod_pos(longint sec, int unsigned ns);
    /*verilator no_inline_task*/
    return longint'(gfh_dpi_tod_pos(sec, ns));
  endfunction

  // ToD that loads a given position, with seconds at or after base_sec
  function automatic void pos_tod(input longint pos, input longint base_sec, output longint sec,
                                  output int unsigned ns);
    longint frame_base;
    longint offset;
    /*verilator no_inline_task*/
    for (longint s = base_sec; s < base_sec + 64; s++) begin
      frame_base = ((s * 100) % 256) * FRAME_CYC;
      offset = pmod(pos - frame_base);
      if (offset < 614_400_000) begin
        sec = s;
        ns  = int'((offset * 625 + 383) / 384);
        return;
      end
    end
    tb_fail("no ToD for position");
  endfunction

  // SYMBOLS
  localparam int NSYM = SYM_PER_PERIOD;

  function automatic int sym_wrap(longint value);
    longint r;
    /*verilator no_inline_task*/
    r = value % NSYM;
    if (r < 0) r += NSYM;
    return int'(r);
  endfunction

  function automatic int slot_of_sym(int sym_idx);
    /*verilator no_inline_task*/
    return sym_idx / 14;
  endfunction

  function automatic int air_of(int sym_idx);
    /*verilator no_inline_task*/
    return gfh_dpi_air_time(sym_idx);
  endfunction

  // Symbol whose air interval holds now
  function automatic int sym_at(longint now);
    int slot;
    longint offset;
    int k;
    /*verilator no_inline_task*/
    slot = int'(now / SLOT_CYC);
    offset = now % SLOT_CYC;
    k = 0;
    for (int j = 1; j < 14; j++) if (offset >= longint'(sym_offset(4'(j)))) k = j;
    return slot * 14 + k;
  endfunction

  // CONFIGURATION MIRROR
  typedef struct {
    int prb;
    int layers;
    int width;
  } car_t;

  car_t car_old[NCARRIER];
  car_t car_new[NCARRIER];
  int car_eff[NCARRIER];
  bit car_pending[NCARRIER];

  int unsigned dl_open_ns = 125000;
  int unsigned dl_close_ns = 40000;
  int unsigned dl_playout_ns = 30000;
  int unsigned ul_open_ns = 125000;
  int unsigned ul_close_ns = 0;
  int unsigned ul_txwin_ns = 55000;
  int unsigned ul_guard_ns = 2000;
  int unsigned rate_mbps = 20000;
  int unsigned bucket_bytes = 18000;
  int unsigned ethertype = 32'h88B5;
  bit vlan_en;
  int unsigned vlan_tci;
  bit jumbo;
  longint unsigned dst_mac;
  longint unsigned src_mac;

  function automatic car_t car_at(int c, int slot);
    /*verilator no_inline_task*/
    if (car_pending[c] && int'(slot_sub(SLOT_W'(slot), SLOT_W'(car_eff[c]))) >= SLOT_PER_PERIOD / 2)
      return car_old[c];
    return car_new[c];
  endfunction

  // Register reset values
  function automatic void mirror_reset();
    /*verilator no_inline_task*/
    for (int c = 0; c < NCARRIER; c++) begin
      car_new[c] = '{prb: 0, layers: 4, width: 9};
      car_old[c] = car_new[c];
      car_pending[c] = 0;
      car_eff[c] = 0;
    end
    mirror_reset_groups();
  endfunction

  // Reset values of the window, shaper and Ethernet groups
  function automatic void mirror_reset_groups();
    /*verilator no_inline_task*/
    dl_open_ns = 125000;
    dl_close_ns = 40000;
    dl_playout_ns = 30000;
    ul_open_ns = 125000;
    ul_close_ns = 0;
    ul_txwin_ns = 55000;
    ul_guard_ns = 2000;
    rate_mbps = 20000;
    bucket_bytes = 18000;
    ethertype = 32'h88B5;
    vlan_en = 0;
    vlan_tci = 0;
    jumbo = 0;
    dst_mac = 0;
    src_mac = 0;
  endfunction

  function automatic int dl_open_cyc();
    /*verilator no_inline_task*/
    return int'(ns2cyc(dl_open_ns));
  endfunction
  function automatic int dl_close_cyc();
    /*verilator no_inline_task*/
    return int'(ns2cyc(dl_close_ns));
  endfunction
  function automatic int dl_playout_cyc();
    /*verilator no_inline_task*/
    return int'(ns2cyc(dl_playout_ns));
  endfunction

  // Pushes the mirror into the model
  function automatic void model_cfg_windows();
    /*verilator no_inline_task*/
    gfh_dpi_cfg_windows(dl_open_ns, dl_close_ns, dl_playout_ns, ul_open_ns, ul_close_ns,
                        ul_txwin_ns, ul_guard_ns);
  endfunction

  function automatic void model_cfg_eth();
    /*verilator no_inline_task*/
    gfh_dpi_cfg_eth(ethertype, vlan_en, vlan_tci, jumbo, dst_mac, src_mac);
  endfunction

  // FRAMES
  function automatic bit [127:0] make_hdr(int msg_type, int carrier, int layer, int seq, int slot,
                                          int start_sym, int num_sym, int section_id, int start_prb,
                                          int num_prb, int width, int beam);
    msg_hdr_t hdr;
    bit [127:0] raw;
    /*verilator no_inline_task*/
    hdr = '0;
    hdr.version = MSG_VERSION;
    hdr.msg_type = 4'(msg_type);
    hdr.carrier = CAR_W'(carrier);
    hdr.layer = LAYER_W'(layer);
    hdr.seq_id = 8'(seq);
    hdr.frame = 8'(slot / SLOT_PER_FRAME);
    hdr.subframe = 4'((slot % SLOT_PER_FRAME) / 2);
    hdr.slot = 4'(slot % 2);
    hdr.start_sym = 4'(start_sym);
    hdr.num_sym = 4'(num_sym);
    hdr.section_id = SECT_ID_W'(section_id);
    hdr.start_prb = 16'(start_prb);
    hdr.num_prb = 16'(num_prb);
    hdr.width = 8'(width);
    hdr.beam_id = BEAM_W'(beam);
    raw = hdr;

    // The stream byte keeps the layout of the interface specification at every build
    raw[119:112] = {5'd0, 1'(carrier), 2'(layer)};
    return raw;
  endfunction

  function automatic bytes_t encode_frame(bit [127:0] hdr, bytes_t payload);
    byte unsigned pay[M_FRAME_BYTES];
    byte unsigned out[M_FRAME_BYTES];
    bytes_t frame;
    int len;
    /*verilator no_inline_task*/
    if (payload.size() > M_FRAME_BYTES) tb_fail("payload too long for the frame buffer");
    foreach (payload[i]) pay[i] = payload[i];
    len = gfh_dpi_frame_encode(dst_mac, src_mac, vlan_en, vlan_tci, ethertype, hdr, pay,
                               payload.size(), out);
    if (len <= 0) tb_fail("model could not encode a frame");
    for (int i = 0; i < len; i++) frame.push_back(out[i]);
    return frame;
  endfunction

  // One PRB of 12 REs on the wire at a width
  function automatic bytes_t encode_prb(int width, int unsigned re[M_PRB_RE]);
    byte unsigned packed_prb[M_PRB_BYTES];
    bytes_t out;
    int len;
    /*verilator no_inline_task*/
    len = gfh_dpi_compress_prb(width, re, packed_prb);
    if (len != gfh_dpi_prb_bytes(width))
      tb_fail($sformatf("model PRB size %0d at width %0d", len, width));
    for (int i = 0; i < len; i++) out.push_back(packed_prb[i]);
    return out;
  endfunction

  // STIMULUS SAMPLES
  // 256-QAM at about -12 dBFS, or full-range values to reach saturation
  function automatic int unsigned qam_re();
    int i_level;
    int q_level;
    /*verilator no_inline_task*/
    i_level = (2 * int'($urandom_range(15, 0)) - 15) * 628;
    q_level = (2 * int'($urandom_range(15, 0)) - 15) * 628;
    return {16'(q_level), 16'(i_level)};
  endfunction

  function automatic int unsigned random_re();
    /*verilator no_inline_task*/
    return $urandom();
  endfunction

  function automatic int unsigned random_weight();
    /*verilator no_inline_task*/
    // Q1.15 weights of moderate size so four layers rarely saturate
    int wi;
    int wq;
    wi = int'($urandom_range(16383, 0)) - 8192;
    wq = int'($urandom_range(16383, 0)) - 8192;
    return {16'(wq), 16'(wi)};
  endfunction

  // PLAY-OUT BOOKKEEPING
  // Symbols whose play-out started, oldest first, and the carriers whose packet is still owed
  int play_list[$];
  int play_owed[int];
  int play_epoch;  // advances on a time step or reset

  function automatic void play_retire(int sym_idx);
    /*verilator no_inline_task*/
    foreach (play_list[i]) begin
      if (play_list[i] == sym_idx) begin
        play_list.delete(i);
        break;
      end
    end
    play_owed.delete(sym_idx);
    gfh_dpi_dl_done(sym_idx);
  endfunction

  // A UL frame that completed at the MAC TX port
  typedef struct {
    int stream;
    int index;  // in the model's packet list of the stream
    int seq;
    bit flushed;  // queued at a time step, in the model
    longint first_lo;  // cycles that bound the presentation of its first beat
    longint first_hi;
    longint done_cyc;
    longint deadline;
  } tx_record_t;

  // A frame queued for the MAC RX port
  class rx_frame;
    bytes_t data;
    bit mac_error;
    int gap;  // idle MAC cycles before the first beat
    bit to_model;  // the model sees it at its last beat
    bit after_core_release;  // held until the first MAC cycle after a core reset ends
    longint last_cyc;
    function new(bytes_t data, int gap = 0, bit mac_error = 0, bit to_model = 1);
      this.data = data;
      this.gap = gap;
      this.mac_error = mac_error;
      this.to_model = to_model;
    endfunction
  endclass

  function automatic string hex_bytes(bytes_t data, int first, int count);
    string s;
    /*verilator no_inline_task*/
    s = "";
    for (int i = first; i < first + count && i < data.size(); i++)
    s = {s, $sformatf("%02x", data[i])};
    return s;
  endfunction

endpackage
