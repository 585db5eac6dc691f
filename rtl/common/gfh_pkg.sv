// Shared types, widths, message codes and constant tables of Gascoyne-FH.
package gfh_pkg;

  // AIR INTERFACE, IN CORE CYCLES
  localparam int unsigned CYC_PER_SAMPLE = 5;
  localparam int unsigned SYM_CYC = 21920;  // 4,384 samples
  localparam int unsigned SYM0_CYC = 22240;  // symbol 0 of a slot, 4,448 samples
  localparam int unsigned SLOT_CYC = 307200;  // 0.5 ms
  localparam int unsigned SUBFRAME_CYC = 614400;
  localparam int unsigned FRAME_CYC = 6144000;
  localparam int unsigned SYM_PER_SLOT = 14;
  localparam int unsigned SLOT_PER_SUBFRAME = 2;
  localparam int unsigned SUBFRAME_PER_FRAME = 10;
  localparam int unsigned SLOT_PER_FRAME = 20;
  localparam int unsigned FRAME_PER_PERIOD = 256;
  localparam int unsigned SLOT_PER_PERIOD = 5120;
  localparam int unsigned SYM_PER_PERIOD = 71680;
  localparam int unsigned PERIOD_CYC = 1572864000;  // frame-ID period, 2.56 s
  localparam int unsigned CYC_PER_US = 614;  // rounded, for comments only
  localparam int unsigned DEADLINE_LEAD_CYC = 3072;  // 5 us before air time

  // WIDTHS
  localparam int unsigned TIME_W = 31;  // cycle inside the period
  localparam int unsigned DTIME_W = 32;  // signed folded difference
  localparam int unsigned SLOT_W = 13;  // slot index 0..5119
  localparam int unsigned SYMIDX_W = 17;  // symbol index 0..71679
  localparam int unsigned SYM_W = 4;  // symbol in slot 0..13
  localparam int unsigned FRAME_W = 8;
  localparam int unsigned SUBFRAME_W = 4;
  localparam int unsigned NS_W = 24;  // window settings in ns
  localparam int unsigned CYCW_W = 24;  // window settings in cycles

  // LAYOUT SIZES
  // Layout runs of the largest units take fewer layers, PRBs and beams and narrower counters, to cut
  // their cell count for place and route. The message header keeps its byte layout.
`ifdef GFH_LAYOUT_REDUCED
  localparam int unsigned NLAYER = 2;
  localparam int unsigned NPRB_MAX = 24;  // a 10 MHz carrier
  localparam int unsigned NBEAM = 512;
  localparam int unsigned CNT_W = 12;
`else
  localparam int unsigned NLAYER = 4;
  localparam int unsigned NPRB_MAX = 273;
  localparam int unsigned NBEAM = 1024;
  localparam int unsigned CNT_W = 32;  // event counters
`endif

  localparam int unsigned NCARRIER = 2;
  localparam int unsigned NANT = 8;
  localparam int unsigned NSTREAM = NCARRIER * NLAYER;
  localparam int unsigned CAR_W = 1;
  localparam int unsigned LAYER_W = $clog2(NLAYER);
  localparam int unsigned ANT_W = 3;
  localparam int unsigned STREAM_W = CAR_W + LAYER_W;
  localparam int unsigned HDR_LAYER_W = 2;  // header layer field at every size

  localparam int unsigned PRB_W = 9;
  localparam int unsigned NPRB_W = 9;  // PRB count 1..273
  localparam int unsigned CAP_HALVES = 2;  // UL capture buffer halves, by symbol parity
  localparam int unsigned SC_PER_PRB = 12;
  localparam int unsigned BEAM_W = $clog2(NBEAM);
  localparam int unsigned SECT_ID_W = 12;
  localparam int unsigned MAX_SECT = 64;  // per layer-symbol
  localparam int unsigned SEQ_W = 8;
  localparam int unsigned EXP_W = 4;
  localparam int unsigned WIDTH_W = 5;  // mantissa width 8..16
  localparam int unsigned WIDTH_MIN = 8;
  localparam int unsigned WIDTH_MAX = 16;

  // SAMPLES AND BEATS
  localparam int unsigned SAMPLE_W = 16;  // Q1.15
  localparam int unsigned RE_W = 32;  // {Q, I}
  localparam int unsigned RE_PER_BEAT = 4;
  localparam int unsigned BEAT_W = RE_W * RE_PER_BEAT;  // 128
  localparam int unsigned RADIO_USER_W = 8;
  localparam int unsigned BEATS_PER_PRB = SC_PER_PRB * NANT / RE_PER_BEAT;  // 24 radio beats
  localparam int unsigned JB_WORDS_PER_PRB = SC_PER_PRB / RE_PER_BEAT;  // 3 words of 4 REs
  localparam int unsigned JB_WORDS_PER_SYM = NPRB_MAX * JB_WORDS_PER_PRB;  // 819
  localparam int unsigned JB_RING = 6;
  localparam int unsigned WEIGHT_ROW_W = NANT * RE_W;  // 256
  localparam int unsigned ACC_W = 36;  // beamformer and combiner partial sums
  localparam int unsigned ROUND_SHIFT = SAMPLE_W - 1;  // Q1.15 products to samples
  localparam logic signed [ACC_W-1:0] ROUND_BIAS = ACC_W'(1) <<< (ROUND_SHIFT - 1);

  // ETHERNET AND FRAMING
  localparam int unsigned MAC_W = 64;
  localparam int unsigned MAC_KEEP_W = MAC_W / 8;
  localparam logic [15:0] ETHERTYPE_DEFAULT = 16'h88B5;
  localparam logic [15:0] TPID_8021Q = 16'h8100;
  localparam int unsigned ETH_HDR_BYTES = 14;
  localparam int unsigned VLAN_TAG_BYTES = 4;
  localparam int unsigned MSG_HDR_BYTES = 16;
  localparam int unsigned MIN_FRAME_BYTES = 60;  // without FCS
  localparam int unsigned WIRE_EXTRA_BYTES = 24;  // preamble 8, FCS 4, gap 12
  localparam int unsigned MAX_FRAME_BYTES = 9022;  // 9,000 MTU, tag, header
  localparam int unsigned FRAME_LEN_W = 14;
  localparam int unsigned SHAPER_FRAC_W = 24;  // fraction bits of shaper tokens and rate
  localparam logic [3:0] MSG_VERSION = 4'h1;

  typedef enum logic [3:0] {
    MSG_DL_C = 4'h0,
    MSG_UL_C = 4'h1,
    MSG_DL_U = 4'h2,
    MSG_UL_U = 4'h3
  } msg_type_e;

  // Message header, 16 bytes after the Ethertype, network byte order.
  typedef struct packed {
    logic [3:0] version;  // byte 0 high
    logic [3:0] msg_type;  // byte 0 low
    logic [7-CAR_W-HDR_LAYER_W:0] stream_rsvd;  // byte 1
    logic [CAR_W-1:0] carrier;
    logic [HDR_LAYER_W-1:0] layer;
    logic [SEQ_W-1:0] seq_id;  // byte 2
    logic [FRAME_W-1:0] frame;  // byte 3
    logic [3:0] subframe;  // byte 4 high
    logic [3:0] slot;  // byte 4 low
    logic [3:0] start_sym;  // byte 5 high
    logic [3:0] num_sym;  // byte 5 low
    logic [3:0] section_rsvd;  // bytes 6-7
    logic [SECT_ID_W-1:0] section_id;
    logic [15:0] start_prb;  // bytes 8-9
    logic [15:0] num_prb;  // bytes 10-11
    logic [7:0] width;  // byte 12
    logic [7:0] rsvd;  // byte 13
    logic [15-BEAM_W:0] beam_rsvd;  // bytes 14-15
    logic [BEAM_W-1:0] beam_id;
  } msg_hdr_t;

  // PRB sizes on the wire
  function automatic logic [5:0] prb_bytes(input logic [WIDTH_W-1:0] width);
    prb_bytes = (width == 5'd16) ? 6'd48 : 6'(1 + 3 * int'(width));
  endfunction

  // PRBs per packet, per MTU and width
  function automatic logic [PRB_W-1:0] prbs_per_packet(input logic jumbo,
                                                       input logic [WIDTH_W-1:0] width);
    logic [PRB_W-1:0] k;
    unique case ({
      jumbo, width
    })
      {1'b0, 5'd8} : k = 9'd59;
      {1'b0, 5'd9} : k = 9'd53;
      {1'b0, 5'd10} : k = 9'd47;
      {1'b0, 5'd11} : k = 9'd43;
      {1'b0, 5'd12} : k = 9'd40;
      {1'b0, 5'd13} : k = 9'd37;
      {1'b0, 5'd14} : k = 9'd34;
      {1'b0, 5'd15} : k = 9'd32;
      {1'b0, 5'd16} : k = 9'd30;
      {1'b1, 5'd8} : k = 9'd273;
      {1'b1, 5'd9} : k = 9'd273;
      {1'b1, 5'd10} : k = 9'd273;
      {1'b1, 5'd11} : k = 9'd264;
      {1'b1, 5'd12} : k = 9'd242;
      {1'b1, 5'd13} : k = 9'd224;
      {1'b1, 5'd14} : k = 9'd208;
      {1'b1, 5'd15} : k = 9'd195;
      {1'b1, 5'd16} : k = 9'd187;
      default: k = 9'd0;
    endcase
    prbs_per_packet = k;
  endfunction

  // Saturate (acc >>> 15) to a sample, with the rounding bias already in acc
  function automatic logic [SAMPLE_W-1:0] round_sample(input logic signed [ACC_W-1:0] acc);
    logic [ACC_W-ROUND_SHIFT-SAMPLE_W:0] top;
    top = acc[ACC_W-1:ROUND_SHIFT+SAMPLE_W-1];
    if (&top || ~|top) round_sample = acc[ROUND_SHIFT+SAMPLE_W-1:ROUND_SHIFT];
    else
      round_sample = acc[ACC_W-1] ? {1'b1, {(SAMPLE_W - 1) {1'b0}}} : {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  endfunction

  // TIME
  typedef logic [TIME_W-1:0] time_t;
  typedef logic signed [DTIME_W-1:0] dtime_t;
  typedef logic [SLOT_W-1:0] slot_idx_t;
  typedef logic [SYMIDX_W-1:0] sym_idx_t;
  typedef logic [CAP_HALVES-1:0][NPRB_W-1:0] half_prbs_t;  // PRBs captured, per buffer half
  typedef sym_idx_t [CAP_HALVES-1:0] half_syms_t;

  // Start of symbol k inside its slot
  function automatic logic [18:0] sym_offset(input logic [SYM_W-1:0] sym);
    sym_offset = (sym == 4'd0) ? 19'd0 : 19'(SYM0_CYC + (int'(sym) - 1) * SYM_CYC);
  endfunction

  function automatic logic [14:0] sym_len(input logic [SYM_W-1:0] sym);
    sym_len = (sym == 4'd0) ? 15'(SYM0_CYC) : 15'(SYM_CYC);
  endfunction

  // a + b mod P, both in [0, P)
  function automatic time_t time_add(input time_t a, input time_t b);
    logic [TIME_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    time_add = (sum >= (TIME_W + 1)'(PERIOD_CYC)) ? time_t'(sum - (TIME_W + 1)'(PERIOD_CYC)) :
        time_t'(sum);
  endfunction

  // a - b mod P, both in [0, P)
  function automatic time_t time_sub(input time_t a, input time_t b);
    logic [TIME_W:0] diff;
    diff = {1'b0, a} - {1'b0, b};
    time_sub = diff[TIME_W] ? time_t'(diff + (TIME_W + 1)'(PERIOD_CYC)) : time_t'(diff);
  endfunction

  // a - b folded into [-P/2, P/2)
  function automatic dtime_t time_diff(input time_t a, input time_t b);
    time_t d;
    d = time_sub(a, b);
    time_diff = (d >= time_t'(PERIOD_CYC / 2)) ? dtime_t'({1'b0, d}) - dtime_t'(PERIOD_CYC) :
        dtime_t'({1'b0, d});
  endfunction

  function automatic slot_idx_t slot_add(input slot_idx_t a, input slot_idx_t b);
    logic [SLOT_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    slot_add = (sum >= (SLOT_W + 1)'(SLOT_PER_PERIOD)) ? slot_idx_t'(sum - (SLOT_W + 1)'(SLOT_PER_PERIOD)) :
        slot_idx_t'(sum);
  endfunction

  function automatic slot_idx_t slot_sub(input slot_idx_t a, input slot_idx_t b);
    logic [SLOT_W:0] diff;
    diff = {1'b0, a} - {1'b0, b};
    slot_sub = diff[SLOT_W] ? slot_idx_t'(diff + (SLOT_W + 1)'(SLOT_PER_PERIOD)) : slot_idx_t'(diff);
  endfunction

  function automatic sym_idx_t sym_add(input sym_idx_t a, input sym_idx_t b);
    logic [SYMIDX_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    sym_add = (sum >= (SYMIDX_W + 1)'(SYM_PER_PERIOD)) ? sym_idx_t'(sum - (SYMIDX_W + 1)'(SYM_PER_PERIOD)) :
        sym_idx_t'(sum);
  endfunction

  function automatic sym_idx_t sym_sub(input sym_idx_t a, input sym_idx_t b);
    logic [SYMIDX_W:0] diff;
    diff = {1'b0, a} - {1'b0, b};
    sym_sub = diff[SYMIDX_W] ? sym_idx_t'(diff + (SYMIDX_W + 1)'(SYM_PER_PERIOD)) : sym_idx_t'(diff);
  endfunction

  // Slot index of the frame, subframe and slot fields
  function automatic slot_idx_t slot_of(input logic [FRAME_W-1:0] frame, input logic [3:0] subframe,
                                        input logic slot);
    slot_of = slot_idx_t'(int'(frame) * SLOT_PER_FRAME + int'(subframe) * SLOT_PER_SUBFRAME + int'(slot));
  endfunction

  // Time base state seen by every unit
  typedef struct packed {
    logic locked;
    time_t now;  // core cycle inside the period
    slot_idx_t slot;  // air slot containing now
    logic [SYM_W-1:0] sym;  // air symbol containing now
    logic sym_start;  // first cycle of the air symbol (slot, sym)
    logic step;  // one-cycle pulse, position reloaded
  } tb_state_t;

  // CONFIGURATION, AS APPLIED
  typedef struct packed {
    logic [NPRB_W-1:0] prb;  // 0 disables the carrier
    logic [2:0] layers;  // 1..4
    logic [WIDTH_W-1:0] width;  // 8..16
  } car_cfg_t;

  typedef struct packed {
    logic [CYCW_W-1:0] dl_open;  // cycles before air time
    logic [CYCW_W-1:0] dl_close;
    logic [CYCW_W-1:0] dl_playout;
    logic [CYCW_W-1:0] ul_open;
    logic [CYCW_W-1:0] ul_close;
    logic [CYCW_W-1:0] ul_txwin;  // cycles after the symbol's air end
    logic [CYCW_W-1:0] ul_guard;
    logic [27:0] shaper_inc;  // bytes per cycle, 24 fraction bits
    logic [15:0] bucket_bytes;
    logic [15:0] ethertype;
    logic vlan_en;
    logic [15:0] vlan_tci;
    logic jumbo;  // 9,000-byte MTU
    logic [47:0] dst_mac;
    logic [47:0] src_mac;
  } cfg_t;

  // Per-carrier configuration with its slot-boundary change
  typedef struct packed {
    car_cfg_t old_cfg;  // slots before eff_slot
    car_cfg_t new_cfg;  // slots from eff_slot on
    slot_idx_t eff_slot;
    logic pending;  // old_cfg still in use for some slots
  } car_cfg_sched_t;

  function automatic car_cfg_t car_cfg_for_slot(input car_cfg_sched_t sched, input slot_idx_t slot);
    // A slot is at or after eff_slot when it lies in the half period that starts there
    if (sched.pending && slot_sub(slot, sched.eff_slot) >= slot_idx_t'(SLOT_PER_PERIOD / 2))
      car_cfg_for_slot = sched.old_cfg;
    else car_cfg_for_slot = sched.new_cfg;
  endfunction

  // Configuration that UL capture takes once per carrier-symbol, kept by its packets
  typedef struct packed {
    car_cfg_t car;
    logic jumbo;  // 9,000-byte MTU
    logic vlan;  // 802.1Q tag on its frames
  } cap_cfg_t;

  // INTER-UNIT RECORDS
  // C-plane section from the parser to a section table
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    slot_idx_t slot;
    logic [SYM_W-1:0] start_sym;
    logic [SYM_W-1:0] num_sym;  // 1..14, start + num <= 14
    logic [SECT_ID_W-1:0] section_id;
    logic [PRB_W-1:0] start_prb;
    logic [NPRB_W-1:0] num_prb;
    logic [WIDTH_W-1:0] width;
    logic [BEAM_W-1:0] beam_id;
    time_t arrival;  // core time at the frame's commit in the ingress store
  } cplane_rec_t;

  // Decompressed DL U-plane word: 4 REs of one PRB
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    sym_idx_t sym_idx;
    logic [PRB_W-1:0] prb;
    logic [1:0] word;  // 0..2 inside the PRB
    time_t arrival;
    logic [BEAT_W-1:0] data;  // RE k at [32k +: 32], I low
  } dl_uword_t;

  // Section map entry
  typedef struct packed {
    logic alloc;
    logic [BEAM_W-1:0] beam_id;
  } sect_entry_t;

  // UL section, as listed per layer-symbol
  typedef struct packed {
    logic [SECT_ID_W-1:0] section_id;
    logic [PRB_W-1:0] start_prb;
    logic [NPRB_W-1:0] num_prb;
    logic [BEAM_W-1:0] beam_id;
  } ul_sect_t;

  // One UL packet granted to egress
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    sym_idx_t sym_idx;
    logic [SECT_ID_W-1:0] section_id;
    logic [PRB_W-1:0] start_prb;
    logic [NPRB_W-1:0] num_prb;
    logic [WIDTH_W-1:0] width;
    time_t deadline;  // last byte must leave the MAC port by then
    logic [FRAME_LEN_W-1:0] length;  // frame bytes without FCS
    logic vlan;  // tagged, as captured
  } ul_grant_t;

  // UL section of one symbol, queued per stream in the transmit scheduler
  typedef struct packed {
    sym_idx_t sym_idx;
    logic [SECT_ID_W-1:0] section_id;
    logic [PRB_W-1:0] start_prb;
    logic [NPRB_W-1:0] num_prb;
    logic [WIDTH_W-1:0] width;
    logic jumbo;  // MTU its packets are cut for
    logic vlan;  // tag setting its frames are built with
    time_t deadline;
  } ul_desc_t;

  localparam int unsigned SECT_PKTS_W = 4;  // packets of one UL section, at most 10

  // REGISTER MAP, APB BYTE ADDRESSES (18 BITS)
  localparam int unsigned APB_ADDR_W = 18;
  localparam logic [17:0] A_BEAM_DL = 18'h00000;  // c << 15 | id << 5 | ant << 2
  localparam logic [17:0] A_BEAM_UL = 18'h10000;
  localparam logic [17:0] A_REG = 18'h20000;
  localparam logic [17:0] A_ID = 18'h20000;
  localparam logic [17:0] A_CAR_CFG0 = 18'h20010;
  localparam logic [17:0] A_CAR_CFG1 = 18'h20014;
  localparam logic [17:0] A_WIN_DL_OPEN = 18'h20020;
  localparam logic [17:0] A_WIN_DL_CLOSE = 18'h20024;
  localparam logic [17:0] A_WIN_DL_PLAYOUT = 18'h20028;  // group commit
  localparam logic [17:0] A_WIN_UL_OPEN = 18'h20030;
  localparam logic [17:0] A_WIN_UL_CLOSE = 18'h20034;
  localparam logic [17:0] A_WIN_UL_TXWIN = 18'h20038;
  localparam logic [17:0] A_WIN_UL_GUARD = 18'h2003C;  // group commit
  localparam logic [17:0] A_SHAPER_RATE = 18'h20040;
  localparam logic [17:0] A_SHAPER_BUCKET = 18'h20044;  // group commit
  localparam logic [17:0] A_ETH_TYPE = 18'h20050;
  localparam logic [17:0] A_ETH_MTU = 18'h20054;
  localparam logic [17:0] A_ETH_DA_LO = 18'h20058;
  localparam logic [17:0] A_ETH_DA_HI = 18'h2005C;
  localparam logic [17:0] A_ETH_SA_LO = 18'h20060;
  localparam logic [17:0] A_ETH_SA_HI = 18'h20064;  // group commit
  localparam logic [17:0] A_BEAM_COMMIT = 18'h20080;
  localparam logic [17:0] A_UL_BEAM_COMMIT = 18'h20084;
  localparam logic [17:0] A_STATUS = 18'h20090;
  localparam logic [17:0] A_IRQ_STATUS = 18'h20094;
  localparam logic [17:0] A_IRQ_ENABLE = 18'h20098;
  localparam logic [17:0] A_TIME_CYCLE = 18'h200A0;
  localparam logic [17:0] A_TIME_POS = 18'h200A4;
  localparam logic [17:0] A_COUNTER = 18'h20400;  // + 4 * counter index
  localparam logic [31:0] ID_VALUE = 32'h4746_4801;

  // CONFIGURATION REJECT REASONS (STATUS[7:0])
  typedef enum logic [7:0] {
    RSN_NONE = 8'd0,
    RSN_RANGE = 8'd1,  // a field outside its range
    RSN_ANTENNAS = 8'd2,  // ant other than 8
    RSN_DL_LOAD = 8'd3,
    RSN_DL_OPEN = 8'd5,  // open past the ring
    RSN_DL_LATENCY = 8'd6,  // close - playout below the ingress latency
    RSN_DL_PLAYOUT = 8'd7,  // playout - 5 us below both carriers' beats
    RSN_UL_TXWIN = 8'd8,  // transmit window past the capture buffer
    RSN_BUCKET = 8'd9,  // bucket below the largest frame
    RSN_RATE_LOW = 8'd10,  // shaper below the UL load
    RSN_RATE_HIGH = 8'd11,  // shaper above the port
    RSN_UL_OPEN = 8'd12,  // UL C-plane window past the section table
    RSN_COMMIT_PENDING = 8'd13,  // weight write or commit while a commit is pending
    RSN_CAR_PENDING = 8'd14  // CAR_CFG write while that carrier's change is pending
  } reason_e;

  // IRQ BITS
  localparam int unsigned IRQ_CFG_REJECT = 0;
  localparam int unsigned IRQ_LOCK = 1;
  localparam int unsigned IRQ_TIME_STEP = 2;
  localparam int unsigned IRQ_DL_LATE_COMMIT = 3;
  localparam int unsigned IRQ_UL_LATE_COMMIT = 4;
  localparam int unsigned IRQ_COMMIT_ERR = 5;
  localparam int unsigned IRQ_UNDERRUN = 6;
  localparam int unsigned IRQ_ING_DROP = 7;
  localparam int unsigned IRQ_TX_DROP = 8;
  localparam int unsigned IRQ_SECT_REJECT = 9;
  localparam int unsigned IRQ_CAR_PENDING = 10;
  localparam int unsigned IRQ_W = 11;

  // COUNTERS
  localparam int unsigned CNT_INC_W = 9;  // largest increment in one cycle is 511
  localparam int unsigned C_ING_DROP = 0;  // ingress store full or frame too long
  localparam int unsigned C_MAC_ERROR = 1;
  localparam int unsigned C_NOT_FOR_US = 2;
  localparam int unsigned C_CPLANE_DROP = 3;
  localparam int unsigned C_UNDERRUN = 4;
  localparam int unsigned C_TIME_STEP = 5;
  localparam int unsigned C_STEP_DISCARD = 6;  // UL descriptors dropped on a step
  localparam int unsigned C_MALFORMED = 7;  // stream unknown
  localparam int unsigned C_DL_REJ_SLOT = 8;
  localparam int unsigned C_DL_REJ_LATE = 9;
  localparam int unsigned C_DL_REJ_OVERLAP = 10;
  localparam int unsigned C_DL_REJ_FULL = 11;
  localparam int unsigned C_UL_REJ_SLOT = 12;
  localparam int unsigned C_UL_REJ_LATE = 13;
  localparam int unsigned C_UL_REJ_OVERLAP = 14;
  localparam int unsigned C_UL_REJ_FULL = 15;
  localparam int unsigned C_RX_FRAMES = 16;  // committed to the ingress store
  localparam int unsigned C_TX_FRAMES = 17;  // completed at the MAC TX port
  localparam int unsigned C_RX_RESET_LOSS = 18;
  localparam int unsigned C_TX_RESET_LOSS = 19;
  localparam int unsigned C_DL_REJ_RANGE = 20;  // PRB range past the carrier or width mismatch
  localparam int unsigned C_UL_REJ_RANGE = 21;
  localparam int unsigned C_UL_CPLANE_DROP = 22;  // UL section table record queue full
  localparam int unsigned C_UL_SYM_DISCARD = 23;  // UL carrier-symbols received and not captured
  localparam int unsigned NGLOBAL_CNT = 32;
  // Per DL stream s: base + 8 * s + offset
  localparam int unsigned C_DL_STREAM = 32;
  localparam int unsigned CD_MALFORMED = 0;
  localparam int unsigned CD_SEQ_GAP_C = 1;
  localparam int unsigned CD_SEQ_GAP_U = 2;
  localparam int unsigned CD_EARLY = 3;
  localparam int unsigned CD_LATE = 4;
  localparam int unsigned CD_DUPLICATE = 5;
  localparam int unsigned CD_MISSING = 6;
  localparam int unsigned CD_UNSCHEDULED = 7;
  // Per UL stream s: base + 4 * s + offset
  localparam int unsigned C_UL_STREAM = 96;
  localparam int unsigned CU_MALFORMED = 0;
  localparam int unsigned CU_SEQ_GAP_C = 1;
  localparam int unsigned CU_TX_DROP_GRANT = 2;
  localparam int unsigned CU_TX_DROP_RELEASE = 3;
  localparam int unsigned NCNT = 128;

  typedef logic [NCNT-1:0][CNT_INC_W-1:0] cnt_inc_t;

  // FIXED LATENCIES OF READ PORTS, IN CYCLES FROM REQUEST TO DATA
  localparam int unsigned SECT_LK_LAT = 4;  // section map lookup, all 4 layers
  localparam int unsigned SECT_LIST_LAT = 3;  // UL section list entry
  localparam int unsigned JB_RD_LAT = 3;  // jitter buffer word and valid bits
  localparam int unsigned WS_RD_LAT = 3;  // weight store row
  localparam int unsigned CAPBUF_RD_LAT = 2;  // capture buffer word, from the accepted request
  localparam int unsigned CMAC_LAT = 5;  // multiply-accumulate cell, operands to partial sum
  localparam int unsigned BF_LAT = NLAYER + CMAC_LAT;  // beamformer, i_valid to o_valid
  localparam int unsigned COMB_LAT = 10;  // combiner, second beat to o_valid
  localparam int unsigned COMP_LAT = 4;  // compressor, i_last to first word
  localparam int unsigned PLAYOUT_BOUNDARY_LAT = 5;  // play-out start time to DL weight boundary
  localparam int unsigned CAPTURE_BOUNDARY_LAT = 4;  // first radio RX beat to UL weight boundary

  // TIME BASE AND REGISTER FIELDS
  localparam int unsigned PPS_SYNC_LAT = 15;  // first edge sampling PPS high to the load edge
  localparam int unsigned STEP_TOL = 4;  // cycles of PPS disagreement that are not a step

  localparam int unsigned CAR_PRB_LSB = 0;  // CAR_CFG[c]
  localparam int unsigned CAR_LAYERS_LSB = 10;
  localparam int unsigned CAR_LAYERS_W = 3;
  localparam int unsigned CAR_ANT_LSB = 16;
  localparam int unsigned CAR_ANT_W = 4;
  localparam int unsigned CAR_MANT_LSB = 24;
  localparam logic [31:0] CAR_CFG_RESET = 32'h0908_1000;  // prb 0, layers 4, ant 8, mant 9
  localparam int unsigned ETH_TYPE_LSB = 0;  // ETH_TYPE
  localparam int unsigned ETH_VLAN_EN_BIT = 31;
  localparam int unsigned ETH_MTU_LSB = 0;  // ETH_MTU
  localparam int unsigned ETH_TCI_LSB = 16;
  localparam int unsigned MTU_STD = 1500;
  localparam int unsigned MTU_JUMBO = 9000;
  localparam int unsigned STATUS_REASON_LSB = 0;  // STATUS
  localparam int unsigned STATUS_LOCKED_BIT = 8;
  localparam int unsigned STATUS_DL_PENDING_BIT = 9;
  localparam int unsigned STATUS_UL_PENDING_BIT = 10;
  localparam int unsigned STATUS_CAR_PENDING_LSB = 11;  // one bit per carrier
  localparam int unsigned COMMIT_SLOT_LSB = 0;  // BEAM_COMMIT, UL_BEAM_COMMIT
  localparam int unsigned COMMIT_PENDING_BIT = 31;
  localparam int unsigned TIME_POS_SYM_LSB = 0;  // TIME_POS
  localparam int unsigned TIME_POS_SLOT_BIT = 12;
  localparam int unsigned TIME_POS_SUBFRAME_LSB = 16;
  localparam int unsigned TIME_POS_FRAME_LSB = 24;
  localparam int unsigned BEAM_ANT_LSB = 2;  // weight window address
  localparam int unsigned BEAM_ID_LSB = 5;
  localparam int unsigned BEAM_CAR_BIT = 15;

endpackage
