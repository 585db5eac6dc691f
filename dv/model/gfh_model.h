#ifndef GFH_MODEL_H
#define GFH_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* AIR INTERFACE, IN CORE CYCLES */
#define GFH_PERIOD 1572864000u
#define GFH_SLOT_CYC 307200u
#define GFH_SYM0_CYC 22240u
#define GFH_SYM_CYC 21920u
#define GFH_DEADLINE_LEAD 3072u
#define GFH_SLOTS 5120u
#define GFH_SYMS 71680u
#define GFH_SYM_PER_SLOT 14

/* SIZES */
/* GFH_LAYOUT_REDUCED takes the reduced layout sizes of gfh_pkg, as the RTL build does */
#ifdef GFH_LAYOUT_REDUCED
#define GFH_NLAYER 2
#define GFH_NPRB 24
#define GFH_NBEAM 512
#define GFH_CNT_MAX 0xFFFu
#else
#define GFH_NLAYER 4
#define GFH_NPRB 273
#define GFH_NBEAM 1024
#define GFH_CNT_MAX 0xFFFFFFFFu
#endif
#define GFH_NCARRIER 2
#define GFH_NANT 8
#define GFH_NSTREAM (GFH_NCARRIER * GFH_NLAYER)
#define GFH_SC 12
#define GFH_BEATS_PER_PRB 24
#define GFH_MAX_SECT 64
#define GFH_RING 6
#define GFH_PRB_MAX_BYTES 48
#define GFH_MAX_FRAME 9022
#define GFH_FRAME_BUF 9216
#define GFH_ETHERTYPE_DEFAULT 0x88B5
#define GFH_BUCKET_DEFAULT 18000u
#define GFH_TPID 0x8100

/* MESSAGE TYPES */
#define GFH_MSG_DL_C 0
#define GFH_MSG_UL_C 1
#define GFH_MSG_DL_U 2
#define GFH_MSG_UL_U 3

/* DIRECTIONS */
#define GFH_DL 0
#define GFH_UL 1

/* RECEIVED FRAME OUTCOMES */
#define GFH_RX_ACCEPT 0
#define GFH_RX_ING_DROP 1
#define GFH_RX_NOT_FOR_US 2
#define GFH_RX_MALFORMED 3
#define GFH_RX_MALFORMED_STREAM 4
#define GFH_RX_HELD 5 /* C-plane past the receive checks, section not yet checked */

/* SECTION OUTCOMES */
#define GFH_SECT_ACCEPT 0
#define GFH_SECT_REJ_SLOT 1
#define GFH_SECT_REJ_LATE 2
#define GFH_SECT_REJ_RANGE 3
#define GFH_SECT_REJ_OVERLAP 4
#define GFH_SECT_REJ_FULL 5

/* U-PLANE PRB OUTCOMES */
#define GFH_UP_KEPT 0
#define GFH_UP_EARLY 1
#define GFH_UP_LATE 2
#define GFH_UP_DUPLICATE 3

/* BOUNDARY OUTCOMES */
#define GFH_COMMIT_NONE 0
#define GFH_COMMIT_APPLIED 1
#define GFH_COMMIT_LATE 2

/* COUNTER INDICES, AS IN THE REGISTER MAP */
#define GFH_C_ING_DROP 0
#define GFH_C_MAC_ERROR 1
#define GFH_C_NOT_FOR_US 2
#define GFH_C_CPLANE_DROP 3
#define GFH_C_UNDERRUN 4
#define GFH_C_TIME_STEP 5
#define GFH_C_STEP_DISCARD 6
#define GFH_C_MALFORMED 7
#define GFH_C_DL_REJ_SLOT 8
#define GFH_C_DL_REJ_LATE 9
#define GFH_C_DL_REJ_OVERLAP 10
#define GFH_C_DL_REJ_FULL 11
#define GFH_C_UL_REJ_SLOT 12
#define GFH_C_UL_REJ_LATE 13
#define GFH_C_UL_REJ_OVERLAP 14
#define GFH_C_UL_REJ_FULL 15
#define GFH_C_RX_FRAMES 16
#define GFH_C_TX_FRAMES 17
#define GFH_C_RX_RESET_LOSS 18
#define GFH_C_TX_RESET_LOSS 19
#define GFH_C_DL_REJ_RANGE 20
#define GFH_C_UL_REJ_RANGE 21
#define GFH_C_UL_CPLANE_DROP 22
#define GFH_C_UL_SYM_DISCARD 23
#define GFH_C_DL_STREAM 32
#define GFH_CD_MALFORMED 0
#define GFH_CD_SEQ_GAP_C 1
#define GFH_CD_SEQ_GAP_U 2
#define GFH_CD_EARLY 3
#define GFH_CD_LATE 4
#define GFH_CD_DUPLICATE 5
#define GFH_CD_MISSING 6
#define GFH_CD_UNSCHEDULED 7
#define GFH_C_UL_STREAM 96
#define GFH_CU_MALFORMED 0
#define GFH_CU_SEQ_GAP_C 1
#define GFH_CU_TX_DROP_GRANT 2
#define GFH_CU_TX_DROP_RELEASE 3
#define GFH_NCNT 128

/*
 * An RE is one 32-bit word with I in bits 15:0 and Q in bits 31:16, both
 * two's complement Q1.15, as on the radio ports and in weight rows.
 */
typedef uint32_t gfh_re_t;

/* Message header fields, one per header field of the framing. */
typedef struct {
  unsigned version;
  unsigned msg_type;
  unsigned stream_rsvd;
  unsigned carrier;
  unsigned layer;
  unsigned seq_id;
  unsigned frame;
  unsigned subframe;
  unsigned slot;
  unsigned start_sym;
  unsigned num_sym;
  unsigned section_rsvd;
  unsigned section_id;
  unsigned start_prb;
  unsigned num_prb;
  unsigned width;
  unsigned rsvd;
  unsigned beam_rsvd;
  unsigned beam_id;
} gfh_hdr_t;

/* Ethernet addressing used to build frames. */
typedef struct {
  uint64_t dst_mac;
  uint64_t src_mac;
  int vlan_en;
  unsigned vlan_tci;
  unsigned ethertype;
} gfh_eth_t;

/* TIME: all values in [0, P) cycles, symbol indices in [0, 71680) */
uint32_t gfh_ns_to_cycles(uint32_t ns);
uint32_t gfh_time_add(uint32_t a, uint32_t b);
uint32_t gfh_time_sub(uint32_t a, uint32_t b);
int32_t gfh_time_diff(uint32_t a, uint32_t b); /* a - b folded into [-P/2, P/2) */
uint32_t gfh_sym_add(uint32_t a, uint32_t b);
uint32_t gfh_sym_sub(uint32_t a, uint32_t b);
uint32_t gfh_slot_add(uint32_t a, uint32_t b);
uint32_t gfh_slot_sub(uint32_t a, uint32_t b);
uint32_t gfh_sym_offset(unsigned sym);
uint32_t gfh_air_time(uint32_t sym_idx);
/* Symbol whose air time interval [air(n), air(n + 1)) holds t */
uint32_t gfh_sym_at(uint32_t t);
/* Position at a PPS edge whose time of day is (sec, ns): frame (sec * 100) mod 256, plus ns */
uint32_t gfh_tod_pos(uint64_t sec, uint32_t ns);

/* FRAMING */
int gfh_prb_bytes(int width);
int gfh_prbs_per_packet(int jumbo, int width);
void gfh_hdr_pack(const gfh_hdr_t *hdr, uint8_t bytes[16]);
void gfh_hdr_unpack(const uint8_t bytes[16], gfh_hdr_t *hdr);

/* Builds a frame and pads it to 60 bytes. Returns its length, or -1 if it would not fit the buffer. */
int gfh_frame_encode(const gfh_eth_t *eth, const gfh_hdr_t *hdr, const uint8_t *payload,
                     int payload_len, uint8_t *frame, int frame_size);

/*
 * Finds the Ethertype after an optional tag and the message header. Returns the offset of the
 * message header, -1 if the frame is too short to hold the header, and sets *ethertype.
 */
int gfh_frame_locate(const uint8_t *frame, int len, unsigned *ethertype);

/* BFP: one PRB of 12 REs. compress returns the bytes written (1 + 3w, or 48 at w = 16). */
int gfh_compress_prb(int width, const gfh_re_t re[GFH_SC], uint8_t *out);
/* decompress returns 1 when the exponent exceeds 16 - w (samples saturate), else 0 */
int gfh_decompress_prb(int width, const uint8_t *in, gfh_re_t re[GFH_SC]);

/* ARITHMETIC */
/* y[lane] from x[layer] and w[layer * 4 + lane] */
void gfh_beamform(const gfh_re_t x[GFH_NLAYER], const gfh_re_t w[GFH_NLAYER * 4], gfh_re_t y[4]);
/* z[layer] from x[ant] and w[layer * 8 + ant] */
void gfh_combine(const gfh_re_t x[GFH_NANT], const gfh_re_t w[GFH_NLAYER * GFH_NANT],
                 gfh_re_t z[GFH_NLAYER]);

/* CONFIGURATION REGISTERS */
/* Configuration words in register-map order */
enum {
  GFH_CW_CAR0,
  GFH_CW_CAR1,
  GFH_CW_DL_OPEN,
  GFH_CW_DL_CLOSE,
  GFH_CW_DL_PLAYOUT,
  GFH_CW_UL_OPEN,
  GFH_CW_UL_CLOSE,
  GFH_CW_UL_TXWIN,
  GFH_CW_UL_GUARD,
  GFH_CW_RATE,
  GFH_CW_BUCKET,
  GFH_CW_ETH_TYPE,
  GFH_CW_ETH_MTU,
  GFH_CW_DA_LO,
  GFH_CW_DA_HI,
  GFH_CW_SA_LO,
  GFH_CW_SA_HI,
  GFH_NCW
};

/* STATUS reason codes */
#define GFH_RSN_NONE 0
#define GFH_RSN_RANGE 1
#define GFH_RSN_ANTENNAS 2
#define GFH_RSN_DL_LOAD 3
#define GFH_RSN_DL_OPEN 5
#define GFH_RSN_DL_LATENCY 6
#define GFH_RSN_DL_PLAYOUT 7
#define GFH_RSN_UL_TXWIN 8
#define GFH_RSN_BUCKET 9
#define GFH_RSN_RATE_LOW 10
#define GFH_RSN_RATE_HIGH 11
#define GFH_RSN_UL_OPEN 12
#define GFH_RSN_COMMIT_PENDING 13
#define GFH_RSN_CAR_PENDING 14

/* Outcome of a write to a word that is only staged */
#define GFH_CFG_STAGED (-1)

/* STATUS and IRQ_STATUS bits kept by the configuration model */
#define GFH_STATUS_CAR_PENDING_LSB 11
#define GFH_IRQ_CFG_REJECT 0
#define GFH_IRQ_COMMIT_ERR 5
#define GFH_IRQ_CAR_PENDING 10

/* Register page address of a configuration word, and the word at an address (-1 if none) */
uint32_t gfh_cfg_addr(int index);
int gfh_cfg_index(uint32_t addr);

/* Reason code of a whole candidate configuration: 0, or the lowest code whose rule fails */
int gfh_cfg_check(const uint32_t word[GFH_NCW]);
/* Slot load and largest frame of a candidate, in bytes */
void gfh_cfg_load(const uint32_t word[GFH_NCW], uint32_t *load, uint32_t *frame_max);

typedef struct {
  uint32_t active[GFH_NCW]; /* as read back */
  uint32_t staged[GFH_NCW];
  int pending[GFH_NCARRIER]; /* slot of the accepted CAR_CFG write still pending, or -1 */
  unsigned reason;
  uint32_t irq; /* IRQ_STATUS bits set by configuration and refused writes */
} gfh_cfg_t;

void gfh_cfg_reset(gfh_cfg_t *cfg);
/* The time base is in a slot: clears the carrier changes it has passed. */
void gfh_cfg_slot(gfh_cfg_t *cfg, uint32_t slot);
/*
 * A full-strobe APB write of a configuration word, taken while the time base is in slot. Returns
 * GFH_CFG_STAGED, 0 when accepted, a reason code when rejected, or GFH_RSN_CAR_PENDING when refused
 * with PSLVERR.
 */
int gfh_cfg_write(gfh_cfg_t *cfg, int index, uint32_t value, int locked, uint32_t slot);
/* A weight write or commit refused because a commit is pending */
void gfh_cfg_commit_refused(gfh_cfg_t *cfg);
/* STATUS reason and car_pending bits */
uint32_t gfh_cfg_status(const gfh_cfg_t *cfg);

/* TRANSACTION-LEVEL MODEL */
typedef struct gfh_model gfh_model_t;

gfh_model_t *gfh_model_new(void);
void gfh_model_free(gfh_model_t *m);
/* Core-domain reset: configuration, time, tables, buffers, weights and counters. */
void gfh_model_reset(gfh_model_t *m);
/* Set when the time base locks, cleared when it unlocks. */
void gfh_model_set_locked(gfh_model_t *m, int locked);
/*
 * While set, a C-plane frame that passes the receive checks stops there, so its section can be
 * checked later by gfh_model_section_add, as when a carrier change falls between the two checks.
 * The held section takes the table's first test (range, layer and width) at this call, which
 * stands for its entry into the table's checks.
 */
void gfh_model_hold_sections(gfh_model_t *m, int hold);
/*
 * CAR_CFG of one carrier. eff_slot < 0 applies at once, otherwise slots from eff_slot on use the
 * new value and earlier ones the previous value.
 */
void gfh_model_cfg_carrier(gfh_model_t *m, int carrier, int prb, int layers, int width,
                           int eff_slot);
void gfh_model_cfg_windows(gfh_model_t *m, uint32_t dl_open_ns, uint32_t dl_close_ns,
                           uint32_t dl_playout_ns, uint32_t ul_open_ns, uint32_t ul_close_ns,
                           uint32_t ul_txwin_ns, uint32_t ul_guard_ns);
/*
 * Ethernet group. Capture takes the MTU and vlan_en for the packets it makes, and every packet
 * keeps them. The other fields are read when a frame is built.
 */
void gfh_model_cfg_eth(gfh_model_t *m, unsigned ethertype, int vlan_en, unsigned vlan_tci,
                       int jumbo, uint64_t dst_mac, uint64_t src_mac);
/*
 * SHAPER_BUCKET in force from now on. A packet meets it when its last PRB is captured, which the
 * model takes as its grant decision, and is dropped there and counted in TX_DROP_GRANT when its
 * frame in whole beats, 8 x ceil(L / 8), is larger. The model cannot place the grant of a packet
 * that is ready and waits for tokens or for its turn, so a test that changes the bucket while one
 * waits names it through gfh_model_ul_meet_bucket.
 */
void gfh_model_cfg_bucket(gfh_model_t *m, uint32_t bucket_bytes);
/* Moves the consumer of a direction's section table to a slot. Play-out and capture also do it. */
void gfh_model_cons_slot(gfh_model_t *m, int dir, uint32_t slot);
/*
 * The time base is at now: the uplink consumer moves to the slot of the air symbol that ended last,
 * in either direction, and the UL late test of a section leaving its record queue uses that symbol.
 * A UL C-plane frame does this at its arrival before its section is checked, and capture start does
 * it too, with its own symbol, because radio RX delivers a symbol only after it has ended. After a
 * time step the caller must do it, with "now" of two cycles before the section leaves its queue,
 * before checking a section that was in flight across the step.
 */
void gfh_model_ul_time(gfh_model_t *m, uint32_t now);

/* BEAM WEIGHTS. write and commit return 1 when refused because a commit is pending. */
int gfh_model_weight_write(gfh_model_t *m, int dir, int carrier, int beam, int ant, uint32_t value);
uint32_t gfh_model_weight_read(gfh_model_t *m, int dir, int carrier, int beam, int ant);
int gfh_model_weight_commit(gfh_model_t *m, int dir, uint32_t slot);
int gfh_model_commit_pending(gfh_model_t *m, int dir);
/* The consumer's boundary into a slot. Returns GFH_COMMIT_NONE, _APPLIED or _LATE. */
int gfh_model_boundary(gfh_model_t *m, int dir, uint32_t slot);
/*
 * 1 when a commit whose APB write completes at time done is judged at the boundary at time
 * boundary, 0 when it waits for the next one (a write completing in the boundary cycle or later).
 */
int gfh_model_commit_in_time(uint32_t done, uint32_t boundary);
/*
 * 1 when a change in effect from time first on is seen by a test made at time test. A CAR_CFG write
 * with PREADY at time a is in effect from a + 1 for the test of a section leaving its record queue.
 */
int gfh_model_change_seen(uint32_t first, uint32_t test);
/*
 * Time at which a section due to leave its record queue at due leaves, when an accepted CAR_CFG write
 * to its carrier had PREADY at ready: a stream takes nothing in the cycle after that PREADY.
 */
uint32_t gfh_model_queue_take(uint32_t ready, uint32_t due);
/* Row the consumer reads: the selected copy, zeros if never committed. */
void gfh_model_weight_row(gfh_model_t *m, int dir, int carrier, int beam, gfh_re_t row[GFH_NANT]);

/* RECEIVED MESSAGES */
/* A whole good MAC frame committed at time arrival. Returns a GFH_RX_ outcome. */
int gfh_model_rx_frame(gfh_model_t *m, const uint8_t *frame, int len, uint32_t arrival);
/*
 * A section checked by a section table as it leaves its record queue, which the call stands for.
 * A UL section of the consumer's slot whose first symbol is at or before the one that ended last
 * (gfh_model_ul_time) is rejected as late, after the slot and window tests and before the range.
 * The range and layer are tested against the carrier configuration in force at the call. The
 * first test (range, layer and width) is the one made when a held frame with the same fields
 * went through gfh_model_rx_frame, or, for a section that was not held, is made at this call.
 * A width change after the first test therefore does not reject the section. Returns a GFH_SECT_
 * outcome.
 */
int gfh_model_section_add(gfh_model_t *m, int dir, int stream, uint32_t slot, int start_sym,
                          int num_sym, int section_id, int start_prb, int num_prb, int width,
                          int beam, uint32_t arrival);
/*
 * A UL section that leaves its record queue from 15 cycles before the strobe that ends its first
 * symbol to 1 cycle after it, which only a forward step brings about, is either rejected as late
 * at the end of its checks or accepted whole, and which depends on where its checks end. The
 * caller gives the model such a section through gfh_model_section_add in time for the capture of
 * its first symbol, so that the model accepts it, and calls this when the block rejected it
 * instead. The section then leaves the table, every packet made of it is removed, and UL_REJ_LATE
 * counts it once. Returns the number of packets removed, or -1 when the table does not hold the
 * section.
 */
int gfh_model_ul_late_reject(gfh_model_t *m, int stream, uint32_t slot, int start_sym,
                             int section_id, int start_prb);
/* One decompressed DL U-plane PRB. Returns a GFH_UP_ outcome. */
int gfh_model_uplane_prb(gfh_model_t *m, int stream, uint32_t sym_idx, int prb, uint32_t arrival,
                         const gfh_re_t re[GFH_SC]);
/* A PRB held by the ring: returns 1 and its REs if kept for that symbol, else 0. */
int gfh_model_jb_read(gfh_model_t *m, int stream, uint32_t sym_idx, int prb, gfh_re_t re[GFH_SC]);

/* DOWNLINK PLAY-OUT */
/*
 * Sets the play-out head. A forward move counts the allocated PRBs of the symbols passed over as
 * missing, in every layer of both carriers, where their slot is still in the table. A symbol whose
 * play-out has started (gfh_model_dl_play) is finished and not passed over, even when it is not yet
 * done, so the symbols passed over begin after the last one started. Ring slots outside
 * [head, head + 5] are emptied.
 */
void gfh_model_dl_rebase(gfh_model_t *m, uint32_t sym_idx);
/* Head symbol, or -1 before the first rebase. */
int gfh_model_dl_head(gfh_model_t *m);
/*
 * Play-out start of a symbol: builds the expected radio TX packets of both carriers and counts
 * missing and unscheduled PRBs, including allocated PRBs outside the slot's configuration, which
 * the block counts once the symbol has been read. The DL boundary is not applied here. Returns the
 * beats of the symbol.
 */
int gfh_model_dl_play(gfh_model_t *m, uint32_t sym_idx);
/* Play-out of the head symbol complete: its ring slot is freed and the head advances. */
void gfh_model_dl_done(gfh_model_t *m, uint32_t sym_idx);
/* Beats of a played carrier-symbol, 0 if none. */
int gfh_model_dl_beats(gfh_model_t *m, int carrier, uint32_t sym_idx);
/* One expected radio TX beat. Returns 0 if the carrier-symbol was not played (or is too old). */
int gfh_model_dl_beat(gfh_model_t *m, int carrier, uint32_t sym_idx, int beat, gfh_re_t data[4],
                      unsigned *tuser, int *tlast);

/* UPLINK */
/*
 * One radio RX beat of carrier-symbol (carrier, sym_idx), beat = 24 * prb + 2 * subcarrier + half.
 * The first beat of a carrier-symbol starts its capture, unless gfh_model_ul_rx_first did, and turns
 * its UL sections into packets with the PRB count, layers and width of the slot, and the MTU and
 * vlan_en in force, at that call. A section on a layer at or above those layers, or past that PRB
 * count, makes no packet and is counted in TX_DROP_GRANT of its stream. The UL boundary is not
 * applied here.
 */
void gfh_model_ul_rx_beat(gfh_model_t *m, int carrier, uint32_t sym_idx, int beat,
                          const gfh_re_t data[4]);
/*
 * First beat of the radio RX packet of (carrier, sym_idx), presented in cycle, a free-running count
 * of core cycles that gfh_model_ul_step uses too. The caller has judged the packet's timing, its
 * symbol and whether it is ahead of the last one captured. Returns 1 when capture starts, or 0 when
 * the packet is discarded and counted in UL_SYM_DISCARD: the block is unlocked, the carrier is
 * disabled for the slot, or the first beat comes in one of the three cycles before the first cycle
 * of a step. A capture that starts earlier than that, while the step is already known, has its
 * packets flushed by the step. Beats of a discarded packet are not passed to gfh_model_ul_rx_beat.
 */
int gfh_model_ul_rx_first(gfh_model_t *m, int carrier, uint32_t sym_idx, int64_t cycle);
/* A radio RX packet discarded by a rule that the caller judged: counted in UL_SYM_DISCARD */
void gfh_model_ul_rx_discard(gfh_model_t *m);
/*
 * A time step whose first cycle of the stepped time (N) is first_cycle on the count of
 * gfh_model_ul_rx_first. It may be called ahead of N. Every packet queued so far is flushed.
 */
void gfh_model_ul_step(gfh_model_t *m, int64_t first_cycle);
/* Packets queued for a stream since reset. */
int gfh_model_ul_packets(gfh_model_t *m, int stream);
/* Returns -1 for no such packet, 1 if it was flushed, 2 if it was dropped as larger than the
   bucket, else 0. */
int gfh_model_ul_packet_info(gfh_model_t *m, int stream, int index, uint32_t *sym_idx,
                             int *section_id, int *start_prb, int *num_prb, int *width,
                             uint32_t *deadline);
/*
 * A ready packet that waits at the head of the deadline order, not yet granted, meets the bucket in
 * force, as after a bucket change. Returns 1 when it is dropped and counted in TX_DROP_GRANT.
 */
int gfh_model_ul_meet_bucket(gfh_model_t *m, int stream, int index);
/* Frame length L of a packet, with the tag setting it was made with, or -1 for no such packet. */
int gfh_model_ul_packet_length(gfh_model_t *m, int stream, int index);
/* Expected egress frame with a given sequence ID. Returns its length, -1 if not all PRBs captured. */
int gfh_model_ul_packet_frame(gfh_model_t *m, int stream, int index, int seq_id, uint8_t *frame,
                              int frame_size);
/* Index of the packet with these header fields, or -1. */
int gfh_model_ul_find(gfh_model_t *m, int stream, uint32_t sym_idx, int section_id, int start_prb);
/*
 * Makes the packets of a captured carrier-symbol again with the MTU and vlan_en in force, for an
 * Ethernet commit that applies to its capture start but reached the model after it.
 */
void gfh_model_ul_remake(gfh_model_t *m, int carrier, uint32_t sym_idx);
/* Marks every packet queued so far as flushed by a time step. */
void gfh_model_ul_flush(gfh_model_t *m);

/*
 * COUNTERS: the model predicts those for which known returns 1. It also counts the drops of
 * sections outside the captured configuration and of packets larger than the bucket in
 * TX_DROP_GRANT, and the radio RX packets it is told of in UL_SYM_DISCARD, but it does not know the
 * drops by the transmit window check nor every discard of the block, so those counters are
 * compared by the tests that control them.
 */
int gfh_model_counter_known(int index);
uint32_t gfh_model_counter(gfh_model_t *m, int index);

#ifdef __cplusplus
}
#endif

#endif
