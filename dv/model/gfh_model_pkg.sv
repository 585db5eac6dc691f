// DPI imports of the Gascoyne-FH reference model.
package gfh_model_pkg;

  // ARRAY SIZES
  localparam int unsigned M_FRAME_BYTES = 9216;  // frame and payload buffers
  localparam int unsigned M_PRB_BYTES = 48;  // one PRB on the wire, any width
  localparam int unsigned M_PRB_RE = 12;

  // DIRECTIONS
  localparam int M_DL = 0;
  localparam int M_UL = 1;

  // RECEIVED FRAME OUTCOMES
  localparam int M_RX_ACCEPT = 0;
  localparam int M_RX_ING_DROP = 1;  // longer than the largest frame
  localparam int M_RX_NOT_FOR_US = 2;  // Ethertype, disabled carrier or layer
  localparam int M_RX_MALFORMED = 3;  // stream unknown, counted globally
  localparam int M_RX_MALFORMED_STREAM = 4;  // counted for its stream
  localparam int M_RX_HELD = 5;  // C-plane past the receive checks, section held

  // SECTION OUTCOMES
  localparam int M_SECT_ACCEPT = 0;
  localparam int M_SECT_REJ_SLOT = 1;
  localparam int M_SECT_REJ_LATE = 2;
  localparam int M_SECT_REJ_RANGE = 3;
  localparam int M_SECT_REJ_OVERLAP = 4;
  localparam int M_SECT_REJ_FULL = 5;

  // U-PLANE PRB OUTCOMES
  localparam int M_UP_KEPT = 0;
  localparam int M_UP_EARLY = 1;
  localparam int M_UP_LATE = 2;
  localparam int M_UP_DUPLICATE = 3;

  // BOUNDARY OUTCOMES
  localparam int M_COMMIT_NONE = 0;
  localparam int M_COMMIT_APPLIED = 1;
  localparam int M_COMMIT_LATE = 2;

  // UL PACKET STATES
  localparam int M_PKT_QUEUED = 0;
  localparam int M_PKT_FLUSHED = 1;  // by a time step
  localparam int M_PKT_OVERSIZE = 2;  // dropped at grant, larger than the bucket

  // TIME
  import "DPI-C" function int gfh_dpi_ns_to_cycles(input int ns);
  import "DPI-C" function int gfh_dpi_air_time(input int sym_idx);
  import "DPI-C" function int gfh_dpi_time_add(
    input int a,
    input int b
  );
  import "DPI-C" function int gfh_dpi_time_sub(
    input int a,
    input int b
  );
  import "DPI-C" function int gfh_dpi_time_diff(
    input int a,
    input int b
  );
  import "DPI-C" function int gfh_dpi_sym_add(
    input int a,
    input int b
  );
  import "DPI-C" function int gfh_dpi_sym_sub(
    input int a,
    input int b
  );
  import "DPI-C" function int gfh_dpi_tod_pos(
    input longint sec,
    input int ns
  );

  // FRAMING
  import "DPI-C" function int gfh_dpi_prb_bytes(input int width);
  import "DPI-C" function int gfh_dpi_prbs_per_packet(
    input int jumbo,
    input int width
  );
  import "DPI-C" function int gfh_dpi_frame_encode(
    input longint dst_mac,
    input longint src_mac,
    input int vlan_en,
    input int vlan_tci,
    input int ethertype,
    input bit [127:0] hdr,
    input byte unsigned payload[M_FRAME_BYTES],
    input int payload_len,
    output byte unsigned frame[M_FRAME_BYTES]
  );
  import "DPI-C" function int gfh_dpi_frame_parse(
    input byte unsigned frame[M_FRAME_BYTES],
    input int len,
    output bit [127:0] hdr,
    output int payload_offset
  );

  // BFP
  import "DPI-C" function int gfh_dpi_compress_prb(
    input int width,
    input int unsigned re[M_PRB_RE],
    output byte unsigned packed_prb[M_PRB_BYTES]
  );
  import "DPI-C" function int gfh_dpi_decompress_prb(
    input int width,
    input byte unsigned packed_prb[M_PRB_BYTES],
    output int unsigned re[M_PRB_RE]
  );

  // ARITHMETIC
  import "DPI-C" function void gfh_dpi_beamform(
    input  int unsigned x[ 4],
    input  int unsigned w[16],
    output int unsigned y[ 4]
  );
  import "DPI-C" function void gfh_dpi_combine(
    input  int unsigned x[ 8],
    input  int unsigned w[32],
    output int unsigned z[ 4]
  );

  // MODEL STATE AND CONFIGURATION
  import "DPI-C" function void gfh_dpi_reset();
  import "DPI-C" function void gfh_dpi_set_locked(input int locked);
  import "DPI-C" function void gfh_dpi_hold_sections(input int hold);
  import "DPI-C" function void gfh_dpi_cfg_carrier(
    input int carrier,
    input int prb,
    input int layers,
    input int width,
    input int eff_slot
  );
  import "DPI-C" function void gfh_dpi_cfg_windows(
    input int dl_open_ns,
    input int dl_close_ns,
    input int dl_playout_ns,
    input int ul_open_ns,
    input int ul_close_ns,
    input int ul_txwin_ns,
    input int ul_guard_ns
  );
  import "DPI-C" function void gfh_dpi_cfg_eth(
    input int ethertype,
    input int vlan_en,
    input int vlan_tci,
    input int jumbo,
    input longint dst_mac,
    input longint src_mac
  );
  import "DPI-C" function void gfh_dpi_cons_slot(
    input int dir,
    input int slot
  );
  import "DPI-C" function void gfh_dpi_ul_time(input int now);
  import "DPI-C" function void gfh_dpi_cfg_bucket(input int bucket_bytes);

  // BEAM WEIGHTS
  import "DPI-C" function int gfh_dpi_weight_write(
    input int dir,
    input int carrier,
    input int beam,
    input int ant,
    input int unsigned value
  );
  import "DPI-C" function int unsigned gfh_dpi_weight_read(
    input int dir,
    input int carrier,
    input int beam,
    input int ant
  );
  import "DPI-C" function int gfh_dpi_weight_commit(
    input int dir,
    input int slot
  );
  import "DPI-C" function int gfh_dpi_commit_pending(input int dir);
  import "DPI-C" function int gfh_dpi_boundary(
    input int dir,
    input int slot
  );
  import "DPI-C" function int gfh_dpi_commit_in_time(
    input int done,
    input int boundary
  );

  // CHANGES AGAINST A QUEUED SECTION
  import "DPI-C" function int gfh_dpi_change_seen(
    input int first,
    input int test
  );
  import "DPI-C" function int gfh_dpi_queue_take(
    input int ready,
    input int due
  );

  // CONFIGURATION REGISTERS
  localparam int M_CFG_STAGED = -1;  // write of a staged word, not checked

  import "DPI-C" function int gfh_dpi_cfg_write(
    input int addr,
    input int unsigned value,
    input int locked,
    input int slot
  );
  import "DPI-C" function int gfh_dpi_cfg_try(
    input int addr,
    input int unsigned value,
    input int locked,
    input int slot
  );
  import "DPI-C" function int unsigned gfh_dpi_cfg_read(input int addr);
  import "DPI-C" function void gfh_dpi_cfg_slot(input int slot);
  import "DPI-C" function int unsigned gfh_dpi_cfg_status();
  import "DPI-C" function int unsigned gfh_dpi_cfg_irq();
  import "DPI-C" function void gfh_dpi_cfg_irq_clear(input int unsigned mask);
  import "DPI-C" function void gfh_dpi_cfg_load(
    output int load,
    output int frame_max
  );

  // RECEIVED MESSAGES
  import "DPI-C" function int gfh_dpi_rx_frame(
    input byte unsigned frame[M_FRAME_BYTES],
    input int len,
    input int arrival
  );
  import "DPI-C" function int gfh_dpi_section_add(
    input int dir,
    input int stream,
    input int slot,
    input int start_sym,
    input int num_sym,
    input int section_id,
    input int start_prb,
    input int num_prb,
    input int width,
    input int beam,
    input int arrival
  );
  import "DPI-C" function int gfh_dpi_ul_late_reject(
    input int stream,
    input int slot,
    input int start_sym,
    input int section_id,
    input int start_prb
  );
  import "DPI-C" function int gfh_dpi_uplane_prb(
    input int stream,
    input int sym_idx,
    input int prb,
    input int arrival,
    input int unsigned re[M_PRB_RE]
  );

  import "DPI-C" function int gfh_dpi_jb_read(
    input int stream,
    input int sym_idx,
    input int prb,
    output int unsigned re[M_PRB_RE]
  );

  // DOWNLINK PLAY-OUT
  import "DPI-C" function void gfh_dpi_dl_rebase(input int sym_idx);
  import "DPI-C" function int gfh_dpi_dl_head();
  import "DPI-C" function int gfh_dpi_dl_play(input int sym_idx);
  import "DPI-C" function void gfh_dpi_dl_done(input int sym_idx);
  import "DPI-C" function int gfh_dpi_dl_beats(
    input int carrier,
    input int sym_idx
  );
  import "DPI-C" function int gfh_dpi_dl_beat(
    input int carrier,
    input int sym_idx,
    input int beat,
    output bit [127:0] data,
    output int tuser,
    output int tlast
  );

  // UPLINK CAPTURE AND PACKETS
  import "DPI-C" function void gfh_dpi_ul_rx_beat(
    input int carrier,
    input int sym_idx,
    input int beat,
    input bit [127:0] data
  );
  import "DPI-C" function int gfh_dpi_ul_rx_first(
    input int carrier,
    input int sym_idx,
    input longint cycle
  );
  import "DPI-C" function void gfh_dpi_ul_rx_discard();
  import "DPI-C" function void gfh_dpi_ul_step(input longint first_cycle);
  import "DPI-C" function int gfh_dpi_ul_packets(input int stream);
  import "DPI-C" function int gfh_dpi_ul_packet_info(
    input  int stream,
    input  int index,
    output int sym_idx,
    output int section_id,
    output int start_prb,
    output int num_prb,
    output int width,
    output int deadline
  );
  import "DPI-C" function int gfh_dpi_ul_meet_bucket(
    input int stream,
    input int index
  );
  import "DPI-C" function int gfh_dpi_ul_packet_length(
    input int stream,
    input int index
  );
  import "DPI-C" function int gfh_dpi_ul_packet_frame(
    input int stream,
    input int index,
    input int seq_id,
    output byte unsigned frame[M_FRAME_BYTES]
  );
  import "DPI-C" function int gfh_dpi_ul_find(
    input int stream,
    input int sym_idx,
    input int section_id,
    input int start_prb
  );
  import "DPI-C" function void gfh_dpi_ul_remake(
    input int carrier,
    input int sym_idx
  );
  import "DPI-C" function void gfh_dpi_ul_flush();

  // COUNTERS
  import "DPI-C" function int gfh_dpi_counter_known(input int index);
  import "DPI-C" function int unsigned gfh_dpi_counter(input int index);

endpackage
