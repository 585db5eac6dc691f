#include "gfh_model.h"

#include <string.h>

/* TIME */
uint32_t gfh_ns_to_cycles(uint32_t ns) { return (uint32_t)(((uint64_t)ns * 384u) / 625u); }

uint32_t gfh_time_add(uint32_t a, uint32_t b) {
  uint64_t sum = (uint64_t)a + b;
  return (uint32_t)(sum >= GFH_PERIOD ? sum - GFH_PERIOD : sum);
}

uint32_t gfh_time_sub(uint32_t a, uint32_t b) {
  return a >= b ? a - b : (uint32_t)((uint64_t)a + GFH_PERIOD - b);
}

int32_t gfh_time_diff(uint32_t a, uint32_t b) {
  uint32_t d = gfh_time_sub(a, b);
  return d >= GFH_PERIOD / 2 ? (int32_t)((int64_t)d - GFH_PERIOD) : (int32_t)d;
}

uint32_t gfh_sym_add(uint32_t a, uint32_t b) { return (a + b) % GFH_SYMS; }

uint32_t gfh_sym_sub(uint32_t a, uint32_t b) { return (a + GFH_SYMS - b % GFH_SYMS) % GFH_SYMS; }

uint32_t gfh_slot_add(uint32_t a, uint32_t b) { return (a + b) % GFH_SLOTS; }

uint32_t gfh_slot_sub(uint32_t a, uint32_t b) { return (a + GFH_SLOTS - b % GFH_SLOTS) % GFH_SLOTS; }

uint32_t gfh_sym_offset(unsigned sym) {
  return sym == 0 ? 0u : GFH_SYM0_CYC + (sym - 1u) * GFH_SYM_CYC;
}

uint32_t gfh_air_time(uint32_t sym_idx) {
  sym_idx %= GFH_SYMS;
  return (sym_idx / GFH_SYM_PER_SLOT) * GFH_SLOT_CYC + gfh_sym_offset(sym_idx % GFH_SYM_PER_SLOT);
}

uint32_t gfh_sym_at(uint32_t t) {
  uint32_t offset = t % GFH_SLOT_CYC;
  uint32_t sym = offset < GFH_SYM0_CYC ? 0u : 1u + (offset - GFH_SYM0_CYC) / GFH_SYM_CYC;
  return (t / GFH_SLOT_CYC) * GFH_SYM_PER_SLOT + sym;
}

uint32_t gfh_tod_pos(uint64_t sec, uint32_t ns) {
  uint32_t frame = (uint32_t)((sec * 100u) % 256u);
  return gfh_time_add(frame * 6144000u, gfh_ns_to_cycles(ns) % GFH_PERIOD);
}

/* FRAMING */
int gfh_prb_bytes(int width) { return width == 16 ? 48 : 1 + 3 * width; }

int gfh_prbs_per_packet(int jumbo, int width) {
  int mtu = jumbo ? 9000 : 1500;
  int k;
  if (width < 8 || width > 16) return 0;
  k = (mtu - 16) / gfh_prb_bytes(width);
  return k > GFH_NPRB ? GFH_NPRB : k;
}

void gfh_hdr_pack(const gfh_hdr_t *h, uint8_t b[16]) {
  b[0] = (uint8_t)(((h->version & 0xF) << 4) | (h->msg_type & 0xF));
  b[1] = (uint8_t)(((h->stream_rsvd & 0x1F) << 3) | ((h->carrier & 1) << 2) | (h->layer & 3));
  b[2] = (uint8_t)h->seq_id;
  b[3] = (uint8_t)h->frame;
  b[4] = (uint8_t)(((h->subframe & 0xF) << 4) | (h->slot & 0xF));
  b[5] = (uint8_t)(((h->start_sym & 0xF) << 4) | (h->num_sym & 0xF));
  b[6] = (uint8_t)(((h->section_rsvd & 0xF) << 4) | ((h->section_id >> 8) & 0xF));
  b[7] = (uint8_t)h->section_id;
  b[8] = (uint8_t)(h->start_prb >> 8);
  b[9] = (uint8_t)h->start_prb;
  b[10] = (uint8_t)(h->num_prb >> 8);
  b[11] = (uint8_t)h->num_prb;
  b[12] = (uint8_t)h->width;
  b[13] = (uint8_t)h->rsvd;
  b[14] = (uint8_t)(((h->beam_rsvd & 0x3F) << 2) | ((h->beam_id >> 8) & 3));
  b[15] = (uint8_t)h->beam_id;
}

void gfh_hdr_unpack(const uint8_t b[16], gfh_hdr_t *h) {
  h->version = b[0] >> 4;
  h->msg_type = b[0] & 0xF;
  h->stream_rsvd = b[1] >> 3;
  h->carrier = (b[1] >> 2) & 1;
  h->layer = b[1] & 3;
  h->seq_id = b[2];
  h->frame = b[3];
  h->subframe = b[4] >> 4;
  h->slot = b[4] & 0xF;
  h->start_sym = b[5] >> 4;
  h->num_sym = b[5] & 0xF;
  h->section_rsvd = b[6] >> 4;
  h->section_id = ((unsigned)(b[6] & 0xF) << 8) | b[7];
  h->start_prb = ((unsigned)b[8] << 8) | b[9];
  h->num_prb = ((unsigned)b[10] << 8) | b[11];
  h->width = b[12];
  h->rsvd = b[13];
  h->beam_rsvd = b[14] >> 2;
  h->beam_id = ((unsigned)(b[14] & 3) << 8) | b[15];
}

static void put_mac(uint8_t *p, uint64_t mac) {
  int i;
  for (i = 0; i < 6; i++) p[i] = (uint8_t)(mac >> (8 * (5 - i)));
}

int gfh_frame_encode(const gfh_eth_t *eth, const gfh_hdr_t *hdr, const uint8_t *payload,
                     int payload_len, uint8_t *frame, int frame_size) {
  int n = 0;
  int len;
  int head = 14 + (eth->vlan_en ? 4 : 0) + 16;
  len = head + payload_len;
  if (len < 60) len = 60;
  if (payload_len < 0 || len > frame_size) return -1;
  memset(frame, 0, (size_t)len);
  put_mac(frame, eth->dst_mac);
  put_mac(frame + 6, eth->src_mac);
  n = 12;
  if (eth->vlan_en) {
    frame[n++] = GFH_TPID >> 8;
    frame[n++] = GFH_TPID & 0xFF;
    frame[n++] = (uint8_t)(eth->vlan_tci >> 8);
    frame[n++] = (uint8_t)eth->vlan_tci;
  }
  frame[n++] = (uint8_t)(eth->ethertype >> 8);
  frame[n++] = (uint8_t)eth->ethertype;
  gfh_hdr_pack(hdr, frame + n);
  n += 16;
  if (payload_len > 0) memcpy(frame + n, payload, (size_t)payload_len);
  return len;
}

int gfh_frame_locate(const uint8_t *frame, int len, unsigned *ethertype) {
  int off = 12;
  *ethertype = 0;
  if (len < 14) return -1;
  if (((unsigned)frame[12] << 8 | frame[13]) == GFH_TPID) {
    off = 16;
    if (len < 18) return -1;
  }
  *ethertype = (unsigned)frame[off] << 8 | frame[off + 1];
  off += 2;
  return len >= off + 16 ? off : -1;
}

/* BFP */
static int32_t re_i(gfh_re_t re) { return (int32_t)(int16_t)(re & 0xFFFF); }

static int32_t re_q(gfh_re_t re) { return (int32_t)(int16_t)(re >> 16); }

static gfh_re_t re_make(int32_t i, int32_t q) {
  return ((uint32_t)(uint16_t)q << 16) | (uint16_t)i;
}

static int64_t sat(int64_t v, int bits) {
  int64_t hi = ((int64_t)1 << (bits - 1)) - 1;
  int64_t lo = -((int64_t)1 << (bits - 1));
  return v > hi ? hi : (v < lo ? lo : v);
}

/* Floor of v / 2^s, independent of how the compiler shifts negative values */
static int64_t shift_floor(int64_t v, int s) {
  int64_t d = (int64_t)1 << s;
  return v >= 0 ? v / d : -((-v + d - 1) / d);
}

static int bits_needed(int32_t v) {
  int b = 1;
  while (!(v >= -((int32_t)1 << (b - 1)) && v <= ((int32_t)1 << (b - 1)) - 1)) b++;
  return b;
}

static void put_bits(uint8_t *out, int *pos, uint32_t value, int nbits) {
  int i;
  for (i = nbits - 1; i >= 0; i--) {
    if ((value >> i) & 1u) out[*pos >> 3] |= (uint8_t)(0x80u >> (*pos & 7));
    (*pos)++;
  }
}

static uint32_t get_bits(const uint8_t *in, int *pos, int nbits) {
  uint32_t v = 0;
  int i;
  for (i = 0; i < nbits; i++) {
    v = (v << 1) | ((in[*pos >> 3] >> (7 - (*pos & 7))) & 1u);
    (*pos)++;
  }
  return v;
}

int gfh_compress_prb(int width, const gfh_re_t re[GFH_SC], uint8_t *out) {
  int32_t v[2 * GFH_SC];
  int i;
  int bmax = 0;
  int e;
  int pos;
  for (i = 0; i < GFH_SC; i++) {
    v[2 * i] = re_i(re[i]);
    v[2 * i + 1] = re_q(re[i]);
  }

  if (width == 16) {
    for (i = 0; i < 2 * GFH_SC; i++) {
      out[2 * i] = (uint8_t)((uint16_t)v[i] >> 8);
      out[2 * i + 1] = (uint8_t)v[i];
    }
    return 48;
  }

  /* exponent search */
  for (i = 0; i < 2 * GFH_SC; i++) {
    int b = bits_needed(v[i]);
    if (b > bmax) bmax = b;
  }
  e = bmax > width ? bmax - width : 0;

  /* round half up, saturate, pack MSB first */
  memset(out, 0, (size_t)(1 + 3 * width));
  out[0] = (uint8_t)e;
  pos = 8;
  for (i = 0; i < 2 * GFH_SC; i++) {
    int64_t r = (int64_t)v[i] + (e > 0 ? ((int64_t)1 << (e - 1)) : 0);
    int64_t mant = sat(shift_floor(r, e), width);
    put_bits(out, &pos, (uint32_t)mant & ((1u << width) - 1u), width);
  }
  return 1 + 3 * width;
}

int gfh_decompress_prb(int width, const uint8_t *in, gfh_re_t re[GFH_SC]) {
  int32_t v[2 * GFH_SC];
  int i;
  int e;
  int pos;
  if (width == 16) {
    for (i = 0; i < 2 * GFH_SC; i++) v[i] = (int16_t)(((unsigned)in[2 * i] << 8) | in[2 * i + 1]);
    for (i = 0; i < GFH_SC; i++) re[i] = re_make(v[2 * i], v[2 * i + 1]);
    return 0;
  }
  e = in[0] & 0xF;
  pos = 8;
  for (i = 0; i < 2 * GFH_SC; i++) {
    uint32_t raw = get_bits(in, &pos, width);
    int64_t mant = (raw & (1u << (width - 1))) ? (int64_t)raw - ((int64_t)1 << width) : (int64_t)raw;
    v[i] = (int32_t)sat(mant * ((int64_t)1 << e), 16);
  }
  for (i = 0; i < GFH_SC; i++) re[i] = re_make(v[2 * i], v[2 * i + 1]);
  return e > 16 - width;
}

/* ARITHMETIC */
static gfh_re_t round_re(int64_t acc_r, int64_t acc_i) {
  int64_t r = sat(shift_floor(acc_r + (1 << 14), 15), 16);
  int64_t i = sat(shift_floor(acc_i + (1 << 14), 15), 16);
  return re_make((int32_t)r, (int32_t)i);
}

void gfh_beamform(const gfh_re_t x[GFH_NLAYER], const gfh_re_t w[GFH_NLAYER * 4], gfh_re_t y[4]) {
  int lane;
  int l;
  for (lane = 0; lane < 4; lane++) {
    int64_t acc_r = 0;
    int64_t acc_i = 0;
    for (l = 0; l < GFH_NLAYER; l++) {
      int64_t xr = re_i(x[l]);
      int64_t xi = re_q(x[l]);
      int64_t wr = re_i(w[l * 4 + lane]);
      int64_t wi = re_q(w[l * 4 + lane]);
      acc_r += xr * wr - xi * wi;
      acc_i += xr * wi + xi * wr;
    }
    y[lane] = round_re(acc_r, acc_i);
  }
}

void gfh_combine(const gfh_re_t x[GFH_NANT], const gfh_re_t w[GFH_NLAYER * GFH_NANT],
                 gfh_re_t z[GFH_NLAYER]) {
  int l;
  int a;
  for (l = 0; l < GFH_NLAYER; l++) {
    int64_t acc_r = 0;
    int64_t acc_i = 0;
    for (a = 0; a < GFH_NANT; a++) {
      int64_t xr = re_i(x[a]);
      int64_t xi = re_q(x[a]);
      int64_t wr = re_i(w[l * GFH_NANT + a]);
      int64_t wi = re_q(w[l * GFH_NANT + a]);
      acc_r += xr * wr - xi * wi;
      acc_i += xr * wi + xi * wr;
    }
    z[l] = round_re(acc_r, acc_i);
  }
}

/* CONFIGURATION REGISTERS */
static const uint32_t cfg_addr[GFH_NCW] = {
    0x20010u, 0x20014u, 0x20020u, 0x20024u, 0x20028u, 0x20030u, 0x20034u, 0x20038u, 0x2003Cu,
    0x20040u, 0x20044u, 0x20050u, 0x20054u, 0x20058u, 0x2005Cu, 0x20060u, 0x20064u};

/* Both carriers reset to every layer of the build */
#define CAR_RESET (0x09080000u | ((uint32_t)GFH_NLAYER << 10))

static const uint32_t cfg_reset[GFH_NCW] = {
    CAR_RESET, CAR_RESET, 125000u, 40000u, 30000u, 125000u, 0u, 55000u, 2000u,
    20000u, 18000u, 0x000088B5u, 1500u, 0u, 0u, 0u, 0u};

/* Bits that hold a field; the others are ignored and read as 0 */
static const uint32_t cfg_mask[GFH_NCW] = {
    0x1F0F1DFFu, 0x1F0F1DFFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu,
    0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0x8000FFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu,
    0x0000FFFFu, 0xFFFFFFFFu, 0x0000FFFFu};

#define CAR_PRB(w) ((w) & 0x1FFu)
#define CAR_LAYERS(w) (((w) >> 10) & 0x7u)
#define CAR_ANT(w) (((w) >> 16) & 0xFu)
#define CAR_MANT(w) (((w) >> 24) & 0x1Fu)

uint32_t gfh_cfg_addr(int index) { return index >= 0 && index < GFH_NCW ? cfg_addr[index] : 0u; }

int gfh_cfg_index(uint32_t addr) {
  int i;
  for (i = 0; i < GFH_NCW; i++)
    if (cfg_addr[i] == addr) return i;
  return -1;
}

/* First word and commit word of the group that holds a word */
static void cfg_group(int index, int *first, int *commit) {
  if (index <= GFH_CW_CAR1) {
    *first = index;
    *commit = index;
  } else if (index <= GFH_CW_DL_PLAYOUT) {
    *first = GFH_CW_DL_OPEN;
    *commit = GFH_CW_DL_PLAYOUT;
  } else if (index <= GFH_CW_UL_GUARD) {
    *first = GFH_CW_UL_OPEN;
    *commit = GFH_CW_UL_GUARD;
  } else if (index <= GFH_CW_BUCKET) {
    *first = GFH_CW_RATE;
    *commit = GFH_CW_BUCKET;
  } else {
    *first = GFH_CW_ETH_TYPE;
    *commit = GFH_CW_SA_HI;
  }
}

void gfh_cfg_load(const uint32_t word[GFH_NCW], uint32_t *load, uint32_t *frame_max) {
  int vlan = (int)(word[GFH_CW_ETH_TYPE] >> 31);
  int jumbo = (word[GFH_CW_ETH_MTU] & 0xFFFFu) == 9000u;
  uint64_t sum = 0;
  uint32_t largest = 60;
  int c;
  for (c = 0; c < GFH_NCARRIER; c++) {
    uint32_t w = word[GFH_CW_CAR0 + c];
    int n = (int)CAR_PRB(w);
    int width = (int)CAR_MANT(w);
    int k = gfh_prbs_per_packet(jumbo, width);
    int pb = gfh_prb_bytes(width);
    int packets;
    uint32_t frame;
    if (n == 0 || k == 0) continue;
    packets = (n + k - 1) / k;
    sum += (uint64_t)CAR_LAYERS(w) *
           (14u * ((uint64_t)n * (uint64_t)pb + (uint64_t)packets * (54u + 4u * (unsigned)vlan)) +
            84u);
    frame = 30u + 4u * (unsigned)vlan + (uint32_t)(k * pb);
    if (frame > largest) largest = frame;
  }
  *load = sum > 0xFFFFFFFFull ? 0xFFFFFFFFu : (uint32_t)sum;
  *frame_max = largest;
}

int gfh_cfg_check(const uint32_t word[GFH_NCW]) {
  uint32_t mtu = word[GFH_CW_ETH_MTU] & 0xFFFFu;
  uint32_t rate = word[GFH_CW_RATE];
  uint32_t bucket = word[GFH_CW_BUCKET];
  uint32_t load;
  uint32_t frame_max;
  int64_t open_dl;
  int64_t close_dl;
  int64_t playout;
  int64_t open_ul;
  int64_t close_ul;
  int64_t txwin;
  int64_t guard;
  int64_t prb_sum = 0;
  int range = 0;
  int antennas = 0;
  int c;
  int i;

  /* RANGE and ANTENNAS */
  for (c = 0; c < GFH_NCARRIER; c++) {
    uint32_t w = word[GFH_CW_CAR0 + c];
    if (CAR_PRB(w) > GFH_NPRB) range = 1;
    if (CAR_LAYERS(w) < 1 || CAR_LAYERS(w) > GFH_NLAYER) range = 1;
    if (CAR_MANT(w) < 8 || CAR_MANT(w) > 16) range = 1;
    if (CAR_ANT(w) != GFH_NANT) antennas = 1;
    prb_sum += CAR_PRB(w);
  }
  if (mtu != 1500u && mtu != 9000u) range = 1;
  for (i = GFH_CW_DL_OPEN; i <= GFH_CW_UL_GUARD; i++)
    if (word[i] >= (1u << 24)) range = 1;
  if (rate == 0 || bucket == 0 || bucket > 65535u) range = 1;
  if (range) return GFH_RSN_RANGE;
  if (antennas) return GFH_RSN_ANTENNAS;

  /* LOAD */
  gfh_cfg_load(word, &load, &frame_max);
  if (load > 1500000u) return GFH_RSN_DL_LOAD;

  /* WINDOWS IN CYCLES */
  open_dl = gfh_ns_to_cycles(word[GFH_CW_DL_OPEN]);
  close_dl = gfh_ns_to_cycles(word[GFH_CW_DL_CLOSE]);
  playout = gfh_ns_to_cycles(word[GFH_CW_DL_PLAYOUT]);
  open_ul = gfh_ns_to_cycles(word[GFH_CW_UL_OPEN]);
  close_ul = gfh_ns_to_cycles(word[GFH_CW_UL_CLOSE]);
  txwin = gfh_ns_to_cycles(word[GFH_CW_UL_TXWIN]);
  guard = gfh_ns_to_cycles(word[GFH_CW_UL_GUARD]);
  if (open_dl > 128448) return GFH_RSN_DL_OPEN;
  if (close_dl - playout < 4915) return GFH_RSN_DL_LATENCY;
  if (playout - 3072 < 24 * prb_sum + 64) return GFH_RSN_DL_PLAYOUT;
  if (txwin + guard > 39744) return GFH_RSN_UL_TXWIN;

  /* SHAPER */
  /* the shaper spends whole beats, so the bucket must hold the largest frame rounded up to them */
  if (bucket < 8u * ((frame_max + 7u) / 8u)) return GFH_RSN_BUCKET;
  if (rate > 65535u) rate = 65535u;
  if ((uint64_t)rate * 125u < 2u * (uint64_t)load) return GFH_RSN_RATE_LOW;
  if (rate > 25000u) return GFH_RSN_RATE_HIGH;

  if (open_ul > 284960 || close_ul > open_ul) return GFH_RSN_UL_OPEN;
  return GFH_RSN_NONE;
}

void gfh_cfg_reset(gfh_cfg_t *cfg) {
  int c;
  memcpy(cfg->active, cfg_reset, sizeof(cfg->active));
  memcpy(cfg->staged, cfg_reset, sizeof(cfg->staged));
  for (c = 0; c < GFH_NCARRIER; c++) cfg->pending[c] = -1;
  cfg->reason = 0;
  cfg->irq = 0;
}

void gfh_cfg_slot(gfh_cfg_t *cfg, uint32_t slot) {
  int c;
  for (c = 0; c < GFH_NCARRIER; c++) {
    uint32_t passed;
    if (cfg->pending[c] < 0) continue;
    /* a slot up to half a period after s_w + 2 has passed it, an earlier one has not */
    passed = gfh_slot_sub(slot, gfh_slot_add((uint32_t)cfg->pending[c], 2));
    if (passed >= 1 && passed < GFH_SLOTS / 2) cfg->pending[c] = -1;
  }
}

int gfh_cfg_write(gfh_cfg_t *cfg, int index, uint32_t value, int locked, uint32_t slot) {
  uint32_t candidate[GFH_NCW];
  int first;
  int commit;
  int reason;
  int i;
  if (index < 0 || index >= GFH_NCW) return GFH_CFG_STAGED;
  value &= cfg_mask[index];
  cfg_group(index, &first, &commit);
  if (index != commit) {
    cfg->staged[index] = value;
    return GFH_CFG_STAGED;
  }

  /* a carrier whose change is pending refuses the write unchecked */
  if (locked) gfh_cfg_slot(cfg, slot);
  if (index <= GFH_CW_CAR1 && locked && cfg->pending[index] >= 0) {
    cfg->reason = GFH_RSN_CAR_PENDING;
    cfg->irq |= 1u << GFH_IRQ_CAR_PENDING;
    return GFH_RSN_CAR_PENDING;
  }

  /* written group staged and written, every other group active */
  memcpy(candidate, cfg->active, sizeof(candidate));
  for (i = first; i < commit; i++) candidate[i] = cfg->staged[i];
  candidate[commit] = value;
  reason = gfh_cfg_check(candidate);
  cfg->reason = (unsigned)reason;
  if (reason != GFH_RSN_NONE) {
    cfg->irq |= 1u << GFH_IRQ_CFG_REJECT;
    return reason;
  }
  for (i = first; i <= commit; i++) cfg->active[i] = candidate[i];
  if (index <= GFH_CW_CAR1 && locked) cfg->pending[index] = (int)(slot % GFH_SLOTS);
  return GFH_RSN_NONE;
}

void gfh_cfg_commit_refused(gfh_cfg_t *cfg) {
  cfg->reason = GFH_RSN_COMMIT_PENDING;
  cfg->irq |= 1u << GFH_IRQ_COMMIT_ERR;
}

uint32_t gfh_cfg_status(const gfh_cfg_t *cfg) {
  uint32_t status = cfg->reason & 0xFFu;
  int c;
  for (c = 0; c < GFH_NCARRIER; c++)
    if (cfg->pending[c] >= 0) status |= 1u << (GFH_STATUS_CAR_PENDING_LSB + c);
  return status;
}
