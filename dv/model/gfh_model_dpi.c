#include <string.h>

#include "gfh_model.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

static gfh_model_t *model;
static gfh_cfg_t cfg_regs;
static int cfg_ready;

static gfh_model_t *state(void) {
  if (!model) model = gfh_model_new();
  return model;
}

static gfh_cfg_t *cfg_state(void) {
  if (!cfg_ready) {
    gfh_cfg_reset(&cfg_regs);
    cfg_ready = 1;
  }
  return &cfg_regs;
}

/* bit [127:0] as 16 bytes, byte 0 in bits 127:120 */
static void vec_to_bytes(const svBitVecVal *v, uint8_t b[16]) {
  int i;
  for (i = 0; i < 16; i++) b[i] = (uint8_t)(v[(15 - i) / 4] >> (8 * ((15 - i) % 4)));
}

static void bytes_to_vec(const uint8_t b[16], svBitVecVal *v) {
  int i;
  for (i = 0; i < 4; i++) v[i] = 0;
  for (i = 0; i < 16; i++) v[(15 - i) / 4] |= (svBitVecVal)b[i] << (8 * ((15 - i) % 4));
}

/* TIME */
int gfh_dpi_ns_to_cycles(int ns) { return (int)gfh_ns_to_cycles((uint32_t)ns); }
int gfh_dpi_air_time(int sym_idx) { return (int)gfh_air_time((uint32_t)sym_idx); }
int gfh_dpi_time_add(int a, int b) { return (int)gfh_time_add((uint32_t)a, (uint32_t)b); }
int gfh_dpi_time_sub(int a, int b) { return (int)gfh_time_sub((uint32_t)a, (uint32_t)b); }
int gfh_dpi_time_diff(int a, int b) { return gfh_time_diff((uint32_t)a, (uint32_t)b); }
int gfh_dpi_sym_add(int a, int b) { return (int)gfh_sym_add((uint32_t)a, (uint32_t)b); }
int gfh_dpi_sym_sub(int a, int b) { return (int)gfh_sym_sub((uint32_t)a, (uint32_t)b); }

int gfh_dpi_tod_pos(long long sec, int ns) {
  return (int)gfh_tod_pos((uint64_t)sec, (uint32_t)ns);
}

/* FRAMING */
int gfh_dpi_prb_bytes(int width) { return gfh_prb_bytes(width); }
int gfh_dpi_prbs_per_packet(int jumbo, int width) { return gfh_prbs_per_packet(jumbo, width); }

int gfh_dpi_frame_encode(long long dst_mac, long long src_mac, int vlan_en, int vlan_tci,
                         int ethertype, const svBitVecVal *hdr, const unsigned char *payload,
                         int payload_len, unsigned char *frame) {
  gfh_eth_t eth;
  gfh_hdr_t h;
  uint8_t b[16];
  eth.dst_mac = (uint64_t)dst_mac & 0xFFFFFFFFFFFFull;
  eth.src_mac = (uint64_t)src_mac & 0xFFFFFFFFFFFFull;
  eth.vlan_en = vlan_en;
  eth.vlan_tci = (unsigned)vlan_tci;
  eth.ethertype = (unsigned)ethertype & 0xFFFF;
  vec_to_bytes(hdr, b);
  gfh_hdr_unpack(b, &h);
  return gfh_frame_encode(&eth, &h, payload, payload_len, frame, GFH_FRAME_BUF);
}

int gfh_dpi_frame_parse(const unsigned char *frame, int len, svBitVecVal *hdr,
                        int *payload_offset) {
  unsigned ethertype;
  int off = gfh_frame_locate(frame, len, &ethertype);
  if (off < 0) {
    *payload_offset = -1;
    return -1;
  }
  bytes_to_vec(frame + off, hdr);
  *payload_offset = off + 16;
  return (int)ethertype;
}

/* BFP */
int gfh_dpi_compress_prb(int width, const unsigned int *re, unsigned char *packed_prb) {
  memset(packed_prb, 0, GFH_PRB_MAX_BYTES);
  return gfh_compress_prb(width, re, packed_prb);
}

int gfh_dpi_decompress_prb(int width, const unsigned char *packed_prb, unsigned int *re) {
  return gfh_decompress_prb(width, packed_prb, re);
}

/* ARITHMETIC */
void gfh_dpi_beamform(const unsigned int *x, const unsigned int *w, unsigned int *y) {
  gfh_beamform(x, w, y);
}

void gfh_dpi_combine(const unsigned int *x, const unsigned int *w, unsigned int *z) {
  gfh_combine(x, w, z);
}

/* MODEL STATE AND CONFIGURATION */
void gfh_dpi_reset(void) {
  gfh_model_reset(state());
  gfh_cfg_reset(cfg_state());
}
void gfh_dpi_set_locked(int locked) { gfh_model_set_locked(state(), locked); }
void gfh_dpi_hold_sections(int hold) { gfh_model_hold_sections(state(), hold); }

void gfh_dpi_cfg_carrier(int carrier, int prb, int layers, int width, int eff_slot) {
  gfh_model_cfg_carrier(state(), carrier, prb, layers, width, eff_slot);
}

void gfh_dpi_cfg_windows(int dl_open_ns, int dl_close_ns, int dl_playout_ns, int ul_open_ns,
                         int ul_close_ns, int ul_txwin_ns, int ul_guard_ns) {
  gfh_model_cfg_windows(state(), (uint32_t)dl_open_ns, (uint32_t)dl_close_ns,
                        (uint32_t)dl_playout_ns, (uint32_t)ul_open_ns, (uint32_t)ul_close_ns,
                        (uint32_t)ul_txwin_ns, (uint32_t)ul_guard_ns);
}

void gfh_dpi_cfg_eth(int ethertype, int vlan_en, int vlan_tci, int jumbo, long long dst_mac,
                     long long src_mac) {
  gfh_model_cfg_eth(state(), (unsigned)ethertype, vlan_en, (unsigned)vlan_tci, jumbo,
                    (uint64_t)dst_mac, (uint64_t)src_mac);
}

void gfh_dpi_cons_slot(int dir, int slot) { gfh_model_cons_slot(state(), dir, (uint32_t)slot); }
void gfh_dpi_ul_time(int now) { gfh_model_ul_time(state(), (uint32_t)now); }

void gfh_dpi_cfg_bucket(int bucket_bytes) {
  gfh_model_cfg_bucket(state(), (uint32_t)bucket_bytes);
}

/* BEAM WEIGHTS */
int gfh_dpi_weight_write(int dir, int carrier, int beam, int ant, unsigned int value) {
  int refused = gfh_model_weight_write(state(), dir, carrier, beam, ant, value);
  if (refused) gfh_cfg_commit_refused(cfg_state());
  return refused;
}

unsigned int gfh_dpi_weight_read(int dir, int carrier, int beam, int ant) {
  return gfh_model_weight_read(state(), dir, carrier, beam, ant);
}

int gfh_dpi_weight_commit(int dir, int slot) {
  int refused = gfh_model_weight_commit(state(), dir, (uint32_t)slot);
  if (refused) gfh_cfg_commit_refused(cfg_state());
  return refused;
}

int gfh_dpi_commit_pending(int dir) { return gfh_model_commit_pending(state(), dir); }

int gfh_dpi_boundary(int dir, int slot) { return gfh_model_boundary(state(), dir, (uint32_t)slot); }

int gfh_dpi_commit_in_time(int done, int boundary) {
  return gfh_model_commit_in_time((uint32_t)done, (uint32_t)boundary);
}

int gfh_dpi_change_seen(int first, int test) {
  return gfh_model_change_seen((uint32_t)first, (uint32_t)test);
}

int gfh_dpi_queue_take(int ready, int due) {
  return (int)gfh_model_queue_take((uint32_t)ready, (uint32_t)due);
}

/* CONFIGURATION REGISTERS */
int gfh_dpi_cfg_write(int addr, unsigned int value, int locked, int slot) {
  return gfh_cfg_write(cfg_state(), gfh_cfg_index((uint32_t)addr), value, locked, (uint32_t)slot);
}

/* Outcome the write would have now, leaving the registers as they are */
int gfh_dpi_cfg_try(int addr, unsigned int value, int locked, int slot) {
  gfh_cfg_t copy = *cfg_state();
  return gfh_cfg_write(&copy, gfh_cfg_index((uint32_t)addr), value, locked, (uint32_t)slot);
}

unsigned int gfh_dpi_cfg_read(int addr) {
  int index = gfh_cfg_index((uint32_t)addr);
  return index < 0 ? 0u : cfg_state()->active[index];
}

void gfh_dpi_cfg_slot(int slot) { gfh_cfg_slot(cfg_state(), (uint32_t)slot); }
unsigned int gfh_dpi_cfg_status(void) { return gfh_cfg_status(cfg_state()); }
unsigned int gfh_dpi_cfg_irq(void) { return cfg_state()->irq; }
void gfh_dpi_cfg_irq_clear(unsigned int mask) { cfg_state()->irq &= ~mask; }

/* Load and largest frame of the active configuration */
void gfh_dpi_cfg_load(int *load, int *frame_max) {
  uint32_t l;
  uint32_t f;
  gfh_cfg_load(cfg_state()->active, &l, &f);
  *load = (int)l;
  *frame_max = (int)f;
}

/* RECEIVED MESSAGES */
int gfh_dpi_rx_frame(const unsigned char *frame, int len, int arrival) {
  return gfh_model_rx_frame(state(), frame, len, (uint32_t)arrival);
}

int gfh_dpi_section_add(int dir, int stream, int slot, int start_sym, int num_sym, int section_id,
                        int start_prb, int num_prb, int width, int beam, int arrival) {
  return gfh_model_section_add(state(), dir, stream, (uint32_t)slot, start_sym, num_sym,
                               section_id, start_prb, num_prb, width, beam, (uint32_t)arrival);
}

int gfh_dpi_ul_late_reject(int stream, int slot, int start_sym, int section_id, int start_prb) {
  return gfh_model_ul_late_reject(state(), stream, (uint32_t)slot, start_sym, section_id, start_prb);
}

int gfh_dpi_uplane_prb(int stream, int sym_idx, int prb, int arrival, const unsigned int *re) {
  return gfh_model_uplane_prb(state(), stream, (uint32_t)sym_idx, prb, (uint32_t)arrival, re);
}

int gfh_dpi_jb_read(int stream, int sym_idx, int prb, unsigned int *re) {
  return gfh_model_jb_read(state(), stream, (uint32_t)sym_idx, prb, re);
}

/* DOWNLINK PLAY-OUT */
void gfh_dpi_dl_rebase(int sym_idx) { gfh_model_dl_rebase(state(), (uint32_t)sym_idx); }
int gfh_dpi_dl_head(void) { return gfh_model_dl_head(state()); }
int gfh_dpi_dl_play(int sym_idx) { return gfh_model_dl_play(state(), (uint32_t)sym_idx); }
void gfh_dpi_dl_done(int sym_idx) { gfh_model_dl_done(state(), (uint32_t)sym_idx); }

int gfh_dpi_dl_beats(int carrier, int sym_idx) {
  return gfh_model_dl_beats(state(), carrier, (uint32_t)sym_idx);
}

int gfh_dpi_dl_beat(int carrier, int sym_idx, int beat, svBitVecVal *data, int *tuser,
                    int *tlast) {
  gfh_re_t re[4];
  unsigned user = 0;
  int i;
  int found = gfh_model_dl_beat(state(), carrier, (uint32_t)sym_idx, beat, re, &user, tlast);
  if (!found) {
    memset(re, 0, sizeof(re));
    *tlast = 0;
  }
  for (i = 0; i < 4; i++) data[i] = re[i];
  *tuser = (int)user;
  return found;
}

/* UPLINK CAPTURE AND PACKETS */
void gfh_dpi_ul_rx_beat(int carrier, int sym_idx, int beat, const svBitVecVal *data) {
  gfh_re_t re[4];
  int i;
  for (i = 0; i < 4; i++) re[i] = data[i];
  gfh_model_ul_rx_beat(state(), carrier, (uint32_t)sym_idx, beat, re);
}

int gfh_dpi_ul_rx_first(int carrier, int sym_idx, long long cycle) {
  return gfh_model_ul_rx_first(state(), carrier, (uint32_t)sym_idx, (int64_t)cycle);
}

void gfh_dpi_ul_rx_discard(void) { gfh_model_ul_rx_discard(state()); }
void gfh_dpi_ul_step(long long first_cycle) { gfh_model_ul_step(state(), (int64_t)first_cycle); }

int gfh_dpi_ul_packets(int stream) { return gfh_model_ul_packets(state(), stream); }

int gfh_dpi_ul_packet_info(int stream, int index, int *sym_idx, int *section_id, int *start_prb,
                           int *num_prb, int *width, int *deadline) {
  uint32_t sym = 0;
  uint32_t dl = 0;
  int r = gfh_model_ul_packet_info(state(), stream, index, &sym, section_id, start_prb, num_prb,
                                   width, &dl);
  *sym_idx = (int)sym;
  *deadline = (int)dl;
  return r;
}

int gfh_dpi_ul_meet_bucket(int stream, int index) {
  return gfh_model_ul_meet_bucket(state(), stream, index);
}

int gfh_dpi_ul_packet_length(int stream, int index) {
  return gfh_model_ul_packet_length(state(), stream, index);
}

int gfh_dpi_ul_packet_frame(int stream, int index, int seq_id, unsigned char *frame) {
  return gfh_model_ul_packet_frame(state(), stream, index, seq_id, frame, GFH_FRAME_BUF);
}

int gfh_dpi_ul_find(int stream, int sym_idx, int section_id, int start_prb) {
  return gfh_model_ul_find(state(), stream, (uint32_t)sym_idx, section_id, start_prb);
}

void gfh_dpi_ul_remake(int carrier, int sym_idx) {
  gfh_model_ul_remake(state(), carrier, (uint32_t)sym_idx);
}
void gfh_dpi_ul_flush(void) { gfh_model_ul_flush(state()); }

/* COUNTERS */
int gfh_dpi_counter_known(int index) { return gfh_model_counter_known(index); }
unsigned int gfh_dpi_counter(int index) { return gfh_model_counter(state(), index); }

#ifdef __cplusplus
}
#endif
