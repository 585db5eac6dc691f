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
