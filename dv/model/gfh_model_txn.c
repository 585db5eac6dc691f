#include <stdlib.h>
#include <string.h>

#include "gfh_model.h"

#define NBUF 2              /* section slot buffers per direction */
#define NOUT 16             /* played carrier-symbols kept for comparison */
#define NCAP 16             /* captured carrier-symbols kept for packets */
#define SEQ_PLANES 3        /* DL C-plane, DL U-plane, UL C-plane */
#define CFG_SETTLE_SLOTS 4  /* a consumer this far past eff_slot retires the old value */
#define NHELD 16            /* held sections whose first test waits for their queue exit */

/* STATE */
typedef struct {
  int prb;
  int layers;
  int width;
} car_cfg_t;

typedef struct {
  car_cfg_t old_cfg;
  car_cfg_t new_cfg;
  uint32_t eff_slot;
  int pending;
} car_sched_t;

typedef struct {
  int sel;
  int dirty;
  int committed;
  gfh_re_t row[2][GFH_NANT];
} wentry_t;

typedef struct {
  wentry_t entry[GFH_NCARRIER][GFH_NBEAM];
  int pending;
  uint32_t target;
} wstore_t;

typedef struct {
  int section_id;
  int start_prb;
  int num_prb;
  int beam;
} ul_sect_t;

typedef struct {
  uint8_t alloc[GFH_NPRB];
  uint16_t beam[GFH_NPRB];
  int nsect;
  ul_sect_t list[GFH_MAX_SECT];
} layer_sym_t;

typedef struct {
  int valid;
  uint32_t slot;
  layer_sym_t ls[GFH_NSTREAM][GFH_SYM_PER_SLOT];
} slot_buf_t;

typedef struct {
  int cons_valid;
  uint32_t cons_slot;
  int ended_valid; /* uplink: ended holds the air symbol that ended last */
  uint32_t ended;
  slot_buf_t buf[NBUF];
} sect_table_t;

typedef struct {
  int used;
  uint32_t sym;
  uint8_t valid[GFH_NPRB];
  gfh_re_t data[GFH_NPRB][GFH_SC];
} ring_slot_t;

typedef struct {
  int used;
  int carrier;
  uint32_t sym;
  int nbeats;
  gfh_re_t beat[GFH_NPRB * GFH_BEATS_PER_PRB][4];
} dl_out_t;

typedef struct {
  int used;
  int carrier;
  uint32_t sym;
  int width;
  int prb;
  int layers;
  uint8_t done[GFH_NPRB];
  gfh_re_t first_half[4];
  gfh_re_t z[GFH_NLAYER][GFH_SC];
  uint8_t bytes[GFH_NLAYER][GFH_NPRB][GFH_PRB_MAX_BYTES];
} cap_t;

typedef struct {
  int carrier;
  uint32_t sym;
  int section_id;
  int start_prb;
  int num_prb;
  int width;
  int vlan;   /* tag setting taken at capture start */
  int length; /* frame bytes, tag and padding included */
  uint32_t deadline;
  int flushed;
  int oversize; /* dropped at grant, larger than the bucket */
} ul_pkt_t;

typedef struct {
  ul_pkt_t *pkt;
  int count;
  int size;
} pkt_queue_t;

typedef struct {
  int used;
  int dir;
  int stream;
  uint32_t slot;
  int start_sym;
  int num_sym;
  int section_id;
  int start_prb;
  int num_prb;
  int first_fits;
} held_t;

struct gfh_model {
  int locked;
  int hold_sections;
  held_t held[NHELD];
  int held_next;
  car_sched_t car[GFH_NCARRIER];
  uint32_t dl_open;
  uint32_t dl_close;
  uint32_t dl_playout;
  uint32_t ul_open;
  uint32_t ul_close;
  uint32_t ul_txwin;
  uint32_t ul_guard;
  gfh_eth_t eth;
  int jumbo;
  uint32_t bucket; /* SHAPER_BUCKET in force */

  wstore_t ws[2];
  sect_table_t st[2];

  int seq_seen[GFH_NSTREAM][SEQ_PLANES];
  unsigned seq_expect[GFH_NSTREAM][SEQ_PLANES];

  int head_valid;
  uint32_t head;
  uint32_t play_next; /* first symbol whose play-out has not started */
  ring_slot_t ring[GFH_NSTREAM][GFH_RING];

  dl_out_t out[NOUT];
  int out_next;

  cap_t cap[NCAP];
  int cap_next;
  int cap_last_valid;
  uint32_t cap_last_sym;
  pkt_queue_t pkts[GFH_NSTREAM];
  int step_valid;
  int64_t step_first; /* first cycle of the stepped time, on the caller's count */

  uint32_t cnt[GFH_NCNT];
};

/* HELPERS */
static void count(gfh_model_t *m, int index, uint32_t n) {
  uint64_t v = (uint64_t)m->cnt[index] + n;
  m->cnt[index] = v > GFH_CNT_MAX ? GFH_CNT_MAX : (uint32_t)v;
}

static void count_dl(gfh_model_t *m, int stream, int offset, uint32_t n) {
  count(m, GFH_C_DL_STREAM + 8 * stream + offset, n);
}

static void count_ul(gfh_model_t *m, int stream, int offset, uint32_t n) {
  count(m, GFH_C_UL_STREAM + 4 * stream + offset, n);
}

static car_cfg_t cfg_for_slot(const gfh_model_t *m, int carrier, uint32_t slot) {
  const car_sched_t *s = &m->car[carrier];
  if (s->pending && gfh_slot_sub(slot, s->eff_slot) >= GFH_SLOTS / 2) return s->old_cfg;
  return s->new_cfg;
}

/* Lower edge reached: t at or after edge */
static int at_or_after(uint32_t t, uint32_t edge) { return gfh_time_diff(t, edge) >= 0; }

/* WEIGHTS */
int gfh_model_weight_write(gfh_model_t *m, int dir, int carrier, int beam, int ant,
                           uint32_t value) {
  wstore_t *w = &m->ws[dir];
  wentry_t *e = &w->entry[carrier][beam];
  if (w->pending) return 1;
  if (!e->dirty) {
    if (e->committed)
      memcpy(e->row[!e->sel], e->row[e->sel], sizeof(e->row[0]));
    else
      memset(e->row[!e->sel], 0, sizeof(e->row[0]));
    e->dirty = 1;
  }
  e->row[!e->sel][ant] = value;
  return 0;
}

uint32_t gfh_model_weight_read(gfh_model_t *m, int dir, int carrier, int beam, int ant) {
  wentry_t *e = &m->ws[dir].entry[carrier][beam];
  if (e->dirty) return e->row[!e->sel][ant];
  return e->committed ? e->row[e->sel][ant] : 0;
}

int gfh_model_weight_commit(gfh_model_t *m, int dir, uint32_t slot) {
  wstore_t *w = &m->ws[dir];
  if (w->pending) return 1;
  w->pending = 1;
  w->target = slot % GFH_SLOTS;
  return 0;
}

int gfh_model_commit_pending(gfh_model_t *m, int dir) { return m->ws[dir].pending; }

int gfh_model_commit_in_time(uint32_t done, uint32_t boundary) {
  return gfh_time_diff(done, boundary) < 0;
}

/* CHANGES AGAINST A QUEUED SECTION */
int gfh_model_change_seen(uint32_t first, uint32_t test) {
  return gfh_time_diff(test, first) >= 0;
}

uint32_t gfh_model_queue_take(uint32_t ready, uint32_t due) {
  return due == gfh_time_add(ready, 1) ? gfh_time_add(due, 1) : due;
}

int gfh_model_boundary(gfh_model_t *m, int dir, uint32_t slot) {
  wstore_t *w = &m->ws[dir];
  int c;
  int b;
  if (!w->pending || gfh_slot_sub(slot, w->target) >= GFH_SLOTS / 2) return GFH_COMMIT_NONE;
  for (c = 0; c < GFH_NCARRIER; c++) {
    for (b = 0; b < GFH_NBEAM; b++) {
      wentry_t *e = &w->entry[c][b];
      if (e->dirty) {
        e->sel = !e->sel;
        e->committed = 1;
        e->dirty = 0;
      }
    }
  }
  w->pending = 0;
  return slot % GFH_SLOTS == w->target ? GFH_COMMIT_APPLIED : GFH_COMMIT_LATE;
}

void gfh_model_weight_row(gfh_model_t *m, int dir, int carrier, int beam,
                          gfh_re_t row[GFH_NANT]) {
  wentry_t *e = &m->ws[dir].entry[carrier][beam];
  if (e->committed)
    memcpy(row, e->row[e->sel], sizeof(e->row[0]));
  else
    memset(row, 0, sizeof(e->row[0]));
}

/* SECTION TABLES */
static slot_buf_t *st_find(sect_table_t *t, uint32_t slot) {
  int i;
  for (i = 0; i < NBUF; i++)
    if (t->buf[i].valid && t->buf[i].slot == slot) return &t->buf[i];
  return NULL;
}

static void retire_cfg(gfh_model_t *m, uint32_t slot) {
  int c;
  for (c = 0; c < GFH_NCARRIER; c++) {
    car_sched_t *s = &m->car[c];
    uint32_t d = gfh_slot_sub(slot, s->eff_slot);
    if (s->pending && d >= CFG_SETTLE_SLOTS && d < GFH_SLOTS / 2) {
      s->old_cfg = s->new_cfg;
      s->pending = 0;
    }
  }
}

void gfh_model_cons_slot(gfh_model_t *m, int dir, uint32_t slot) {
  sect_table_t *t = &m->st[dir];
  int i;
  slot %= GFH_SLOTS;
  t->cons_valid = 1;
  t->cons_slot = slot;
  if (t->ended_valid && t->ended / GFH_SYM_PER_SLOT != slot) t->ended_valid = 0;
  for (i = 0; i < NBUF; i++) {
    slot_buf_t *b = &t->buf[i];
    if (b->valid && b->slot != slot && b->slot != gfh_slot_add(slot, 1)) b->valid = 0;
  }
  retire_cfg(m, slot);
}

static void ul_ended(gfh_model_t *m, uint32_t sym) {
  gfh_model_cons_slot(m, GFH_UL, sym / GFH_SYM_PER_SLOT);
  m->st[GFH_UL].ended_valid = 1;
  m->st[GFH_UL].ended = sym;
}

void gfh_model_ul_time(gfh_model_t *m, uint32_t now) {
  ul_ended(m, gfh_sym_sub(gfh_sym_at(now), 1));
}

/* Range, layer and width against the configuration of the section's slot */
static int first_test(const gfh_model_t *m, int stream, uint32_t slot, int start_prb, int num_prb,
                      int width) {
  car_cfg_t cfg = cfg_for_slot(m, stream / GFH_NLAYER, slot % GFH_SLOTS);
  return start_prb + num_prb <= cfg.prb && stream % GFH_NLAYER < cfg.layers && width == cfg.width;
}

static void held_put(gfh_model_t *m, int dir, int stream, uint32_t slot, int start_sym,
                     int num_sym, int section_id, int start_prb, int num_prb, int width) {
  held_t *h = &m->held[m->held_next];
  m->held_next = (m->held_next + 1) % NHELD;
  h->used = 1;
  h->dir = dir;
  h->stream = stream;
  h->slot = slot % GFH_SLOTS;
  h->start_sym = start_sym;
  h->num_sym = num_sym;
  h->section_id = section_id;
  h->start_prb = start_prb;
  h->num_prb = num_prb;
  h->first_fits = first_test(m, stream, slot, start_prb, num_prb, width);
}

/* First test of a held section with these fields, which is then released, or -1 if none */
static int held_take(gfh_model_t *m, int dir, int stream, uint32_t slot, int start_sym,
                     int num_sym, int section_id, int start_prb, int num_prb) {
  int i;
  for (i = 0; i < NHELD; i++) {
    held_t *h = &m->held[i];
    if (h->used && h->dir == dir && h->stream == stream && h->slot == slot &&
        h->start_sym == start_sym && h->num_sym == num_sym && h->section_id == section_id &&
        h->start_prb == start_prb && h->num_prb == num_prb) {
      h->used = 0;
      return h->first_fits;
    }
  }
  return -1;
}

int gfh_model_section_add(gfh_model_t *m, int dir, int stream, uint32_t slot, int start_sym,
                          int num_sym, int section_id, int start_prb, int num_prb, int width,
                          int beam, uint32_t arrival) {
  sect_table_t *t = &m->st[dir];
  slot_buf_t *b;
  uint32_t air;
  uint32_t open = dir == GFH_DL ? m->dl_open : m->ul_open;
  uint32_t close = dir == GFH_DL ? m->dl_close : m->ul_close;
  int base = dir == GFH_DL ? GFH_C_DL_REJ_SLOT : GFH_C_UL_REJ_SLOT;
  int range_cnt = dir == GFH_DL ? GFH_C_DL_REJ_RANGE : GFH_C_UL_REJ_RANGE;
  car_cfg_t cfg;
  int first_fits;
  int k;
  int p;
  int i;
  slot %= GFH_SLOTS;
  air = gfh_air_time(slot * GFH_SYM_PER_SLOT + (uint32_t)start_sym);

  /* first test, as held or else now */
  first_fits = held_take(m, dir, stream, slot, start_sym, num_sym, section_id, start_prb, num_prb);
  if (first_fits < 0) first_fits = first_test(m, stream, slot, start_prb, num_prb, width);

  /* Every window is closed before lock, and the section counts as outside its slots */
  if (!m->locked) {
    count(m, base + 0, 1);
    return GFH_SECT_REJ_SLOT;
  }

  /* slot and window */
  if (!t->cons_valid || (slot != t->cons_slot && slot != gfh_slot_add(t->cons_slot, 1)) ||
      !at_or_after(arrival, gfh_time_sub(air, open))) {
    count(m, base + 0, 1);
    return GFH_SECT_REJ_SLOT;
  }
  if (gfh_time_diff(arrival, gfh_time_sub(air, close)) > 0) {
    count(m, base + 1, 1);
    return GFH_SECT_REJ_LATE;
  }

  /* UL first symbol already ended, which only a forward step brings about */
  if (dir == GFH_UL && slot == t->cons_slot && t->ended_valid &&
      start_sym <= (int)(t->ended % GFH_SYM_PER_SLOT)) {
    count(m, base + 1, 1);
    return GFH_SECT_REJ_LATE;
  }

  /* range and layer again at the queue exit */
  cfg = cfg_for_slot(m, stream / GFH_NLAYER, slot);
  if (!first_fits || start_prb + num_prb > cfg.prb || stream % GFH_NLAYER >= cfg.layers) {
    count(m, range_cnt, 1);
    return GFH_SECT_REJ_RANGE;
  }

  b = st_find(t, slot);
  if (b) {
    /* overlap, then a full layer-symbol */
    for (k = start_sym; k < start_sym + num_sym; k++)
      for (p = start_prb; p < start_prb + num_prb; p++)
        if (b->ls[stream][k].alloc[p]) {
          count(m, base + 2, 1);
          return GFH_SECT_REJ_OVERLAP;
        }
    for (k = start_sym; k < start_sym + num_sym; k++)
      if (b->ls[stream][k].nsect >= GFH_MAX_SECT) {
        count(m, base + 3, 1);
        return GFH_SECT_REJ_FULL;
      }
  } else {
    b = &t->buf[0];
    for (i = 0; i < NBUF; i++)
      if (!t->buf[i].valid) b = &t->buf[i];
    memset(b, 0, sizeof(*b));
    b->valid = 1;
    b->slot = slot;
  }

  for (k = start_sym; k < start_sym + num_sym; k++) {
    layer_sym_t *ls = &b->ls[stream][k];
    ul_sect_t *s = &ls->list[ls->nsect++];
    s->section_id = section_id;
    s->start_prb = start_prb;
    s->num_prb = num_prb;
    s->beam = beam;
    for (p = start_prb; p < start_prb + num_prb; p++) {
      ls->alloc[p] = 1;
      ls->beam[p] = (uint16_t)beam;
    }
  }
  return GFH_SECT_ACCEPT;
}

static const layer_sym_t *lookup(gfh_model_t *m, int dir, int stream, uint32_t sym_idx) {
  slot_buf_t *b = st_find(&m->st[dir], sym_idx / GFH_SYM_PER_SLOT);
  return b ? &b->ls[stream][sym_idx % GFH_SYM_PER_SLOT] : NULL;
}

/* JITTER BUFFER */
static ring_slot_t *ring_find(gfh_model_t *m, int stream, uint32_t sym) {
  int i;
  for (i = 0; i < GFH_RING; i++)
    if (m->ring[stream][i].used && m->ring[stream][i].sym == sym) return &m->ring[stream][i];
  return NULL;
}

static void ring_keep_window(gfh_model_t *m) {
  int s;
  int i;
  for (s = 0; s < GFH_NSTREAM; s++)
    for (i = 0; i < GFH_RING; i++) {
      ring_slot_t *r = &m->ring[s][i];
      if (r->used && (!m->head_valid || gfh_sym_sub(r->sym, m->head) >= GFH_RING)) r->used = 0;
    }
}

int gfh_model_uplane_prb(gfh_model_t *m, int stream, uint32_t sym_idx, int prb, uint32_t arrival,
                         const gfh_re_t re[GFH_SC]) {
  uint32_t air = gfh_air_time(sym_idx);
  ring_slot_t *r;
  int i;
  sym_idx %= GFH_SYMS;

  /* window */
  if (!m->locked) {
    count_dl(m, stream, GFH_CD_EARLY, 1);
    return GFH_UP_EARLY;
  }
  if (!at_or_after(arrival, gfh_time_sub(air, m->dl_open))) {
    count_dl(m, stream, GFH_CD_EARLY, 1);
    return GFH_UP_EARLY;
  }
  if (gfh_time_diff(arrival, gfh_time_sub(air, m->dl_close)) > 0) {
    count_dl(m, stream, GFH_CD_LATE, 1);
    return GFH_UP_LATE;
  }

  /* ring */
  if (!m->head_valid || gfh_sym_sub(sym_idx, m->head) >= GFH_RING) {
    count_dl(m, stream, GFH_CD_EARLY, 1);
    return GFH_UP_EARLY;
  }
  r = ring_find(m, stream, sym_idx);
  if (!r) {
    ring_keep_window(m);
    r = &m->ring[stream][0];
    for (i = 0; i < GFH_RING; i++)
      if (!m->ring[stream][i].used) r = &m->ring[stream][i];
    memset(r->valid, 0, sizeof(r->valid));
    r->used = 1;
    r->sym = sym_idx;
  }
  if (r->valid[prb]) {
    count_dl(m, stream, GFH_CD_DUPLICATE, 1);
    return GFH_UP_DUPLICATE;
  }
  r->valid[prb] = 1;
  memcpy(r->data[prb], re, sizeof(r->data[prb]));
  return GFH_UP_KEPT;
}

int gfh_model_jb_read(gfh_model_t *m, int stream, uint32_t sym_idx, int prb, gfh_re_t re[GFH_SC]) {
  ring_slot_t *r = ring_find(m, stream, sym_idx % GFH_SYMS);
  if (!r || !r->valid[prb]) return 0;
  memcpy(re, r->data[prb], sizeof(r->data[prb]));
  return 1;
}

/* DOWNLINK PLAY-OUT */
static void count_passed(gfh_model_t *m, uint32_t from, uint32_t to) {
  sect_table_t *t = &m->st[GFH_DL];
  uint32_t span = gfh_sym_sub(to, from);
  int i;
  int k;
  int s;
  int p;
  for (i = 0; i < NBUF; i++) {
    slot_buf_t *b = &t->buf[i];
    if (!b->valid) continue;
    for (k = 0; k < GFH_SYM_PER_SLOT; k++) {
      uint32_t sym = b->slot * GFH_SYM_PER_SLOT + (uint32_t)k;
      if (gfh_sym_sub(sym, from) >= span) continue;
      for (s = 0; s < GFH_NSTREAM; s++) {
        uint32_t n = 0;
        for (p = 0; p < GFH_NPRB; p++) n += b->ls[s][k].alloc[p];
        count_dl(m, s, GFH_CD_MISSING, n);
      }
    }
  }
}

void gfh_model_dl_rebase(gfh_model_t *m, uint32_t sym_idx) {
  uint32_t from;
  sym_idx %= GFH_SYMS;

  /* Symbols already started finish whole, so only those after them are passed over */
  if (m->head_valid) {
    from = gfh_sym_sub(m->play_next, m->head) < GFH_SYMS / 2 ? m->play_next : m->head;
    if (gfh_sym_sub(sym_idx, from) < GFH_SYMS / 2) count_passed(m, from, sym_idx);
  }
  m->head_valid = 1;
  m->head = sym_idx;
  m->play_next = sym_idx;
  ring_keep_window(m);
  gfh_model_cons_slot(m, GFH_DL, sym_idx / GFH_SYM_PER_SLOT);
}

int gfh_model_dl_head(gfh_model_t *m) { return m->head_valid ? (int)m->head : -1; }

static dl_out_t *out_find(gfh_model_t *m, int carrier, uint32_t sym) {
  int i;
  for (i = 0; i < NOUT; i++)
    if (m->out[i].used && m->out[i].carrier == carrier && m->out[i].sym == sym) return &m->out[i];
  return NULL;
}

/*
 * Allocated PRBs that play-out does not visit, because a carrier change after their sections were
 * accepted put them past prb, in a layer at or above layers, or in a disabled carrier.
 */
static void count_unvisited(gfh_model_t *m, uint32_t sym_idx) {
  uint32_t slot = sym_idx / GFH_SYM_PER_SLOT;
  int s;
  int p;
  for (s = 0; s < GFH_NSTREAM; s++) {
    car_cfg_t cfg = cfg_for_slot(m, s / GFH_NLAYER, slot);
    const layer_sym_t *ls = lookup(m, GFH_DL, s, sym_idx);
    uint32_t n = 0;
    if (!ls) continue;
    for (p = 0; p < GFH_NPRB; p++)
      if (ls->alloc[p] && (s % GFH_NLAYER >= cfg.layers || p >= cfg.prb)) n++;
    count_dl(m, s, GFH_CD_MISSING, n);
  }
}

int gfh_model_dl_play(gfh_model_t *m, uint32_t sym_idx) {
  uint32_t slot;
  int c;
  int total = 0;
  sym_idx %= GFH_SYMS;
  slot = sym_idx / GFH_SYM_PER_SLOT;
  m->play_next = gfh_sym_add(sym_idx, 1);
  gfh_model_cons_slot(m, GFH_DL, slot);

  for (c = 0; c < GFH_NCARRIER; c++) {
    car_cfg_t cfg = cfg_for_slot(m, c, slot);
    dl_out_t *o;
    const layer_sym_t *ls[GFH_NLAYER];
    ring_slot_t *ring[GFH_NLAYER];
    int l;
    int p;

    /* A symbol played again after a backward step may find its carrier disabled since */
    o = out_find(m, c, sym_idx);
    if (cfg.prb == 0) {
      if (o) o->used = 0;
      continue;
    }
    if (!o) {
      o = &m->out[m->out_next];
      m->out_next = (m->out_next + 1) % NOUT;
    }
    o->used = 1;
    o->carrier = c;
    o->sym = sym_idx;
    o->nbeats = cfg.prb * GFH_BEATS_PER_PRB;
    for (l = 0; l < GFH_NLAYER; l++) {
      int stream = c * GFH_NLAYER + l;
      ls[l] = l < cfg.layers ? lookup(m, GFH_DL, stream, sym_idx) : NULL;
      ring[l] = l < cfg.layers ? ring_find(m, stream, sym_idx) : NULL;
    }

    for (p = 0; p < cfg.prb; p++) {
      gfh_re_t w[GFH_NLAYER][GFH_NANT];
      int use[GFH_NLAYER];
      int j;
      int h;
      for (l = 0; l < GFH_NLAYER; l++) {
        int alloc = ls[l] && ls[l]->alloc[p];
        int valid = ring[l] && ring[l]->valid[p];
        use[l] = alloc && valid;
        if (l < cfg.layers && alloc && !valid) count_dl(m, c * GFH_NLAYER + l, GFH_CD_MISSING, 1);
        if (l < cfg.layers && !alloc && valid)
          count_dl(m, c * GFH_NLAYER + l, GFH_CD_UNSCHEDULED, 1);
        if (use[l])
          gfh_model_weight_row(m, GFH_DL, c, ls[l]->beam[p], w[l]);
        else
          memset(w[l], 0, sizeof(w[l]));
      }
      for (j = 0; j < GFH_SC; j++) {
        gfh_re_t x[GFH_NLAYER];
        for (l = 0; l < GFH_NLAYER; l++) x[l] = use[l] ? ring[l]->data[p][j] : 0;
        for (h = 0; h < 2; h++) {
          gfh_re_t wb[GFH_NLAYER * 4];
          int lane;
          for (l = 0; l < GFH_NLAYER; l++)
            for (lane = 0; lane < 4; lane++) wb[l * 4 + lane] = w[l][4 * h + lane];
          gfh_beamform(x, wb, o->beat[(p * GFH_SC + j) * 2 + h]);
        }
      }
    }
    total += o->nbeats;
  }
  count_unvisited(m, sym_idx);
  return total;
}

void gfh_model_dl_done(gfh_model_t *m, uint32_t sym_idx) {
  int s;
  sym_idx %= GFH_SYMS;
  for (s = 0; s < GFH_NSTREAM; s++) {
    ring_slot_t *r = ring_find(m, s, sym_idx);
    if (r) r->used = 0;
  }
  if (m->head_valid && m->head == sym_idx) m->head = gfh_sym_add(sym_idx, 1);
}

int gfh_model_dl_beats(gfh_model_t *m, int carrier, uint32_t sym_idx) {
  dl_out_t *o = out_find(m, carrier, sym_idx % GFH_SYMS);
  return o ? o->nbeats : 0;
}

int gfh_model_dl_beat(gfh_model_t *m, int carrier, uint32_t sym_idx, int beat, gfh_re_t data[4],
                      unsigned *tuser, int *tlast) {
  dl_out_t *o = out_find(m, carrier, sym_idx % GFH_SYMS);
  if (!o || beat < 0 || beat >= o->nbeats) return 0;
  memcpy(data, o->beat[beat], sizeof(o->beat[beat]));
  *tuser = ((sym_idx % GFH_SYM_PER_SLOT) << 4) | ((unsigned)(beat & 1) * 4u << 1) |
           (unsigned)carrier;
  *tlast = beat == o->nbeats - 1;
  return 1;
}

/* UPLINK */
static pkt_queue_t *queue(gfh_model_t *m, int stream) { return &m->pkts[stream]; }

static void push_packet(gfh_model_t *m, int stream, const ul_pkt_t *p) {
  pkt_queue_t *q = queue(m, stream);
  if (q->count == q->size) {
    q->size = q->size ? 2 * q->size : 64;
    q->pkt = (ul_pkt_t *)realloc(q->pkt, (size_t)q->size * sizeof(ul_pkt_t));
  }
  q->pkt[q->count++] = *p;
}

/* L of a UL packet: Ethernet header, tag, message header and PRBs, padded to 60 */
static int frame_length(int vlan, int num_prb, int width) {
  int length = 14 + 4 * (vlan != 0) + 16 + num_prb * gfh_prb_bytes(width);
  return length < 60 ? 60 : length;
}

/* Whole beats the shaper spends on a frame */
static uint32_t frame_beat_bytes(int length) { return 8u * (((uint32_t)length + 7u) / 8u); }

static cap_t *cap_find(gfh_model_t *m, int carrier, uint32_t sym) {
  int i;
  for (i = 0; i < NCAP; i++)
    if (m->cap[i].used && m->cap[i].carrier == carrier && m->cap[i].sym == sym) return &m->cap[i];
  return NULL;
}

/* Sections of every captured layer of a carrier-symbol become packets at the present MTU */
/* A section outside the captured layers or PRBs is dropped whole, counted when first made */
static void make_packets(gfh_model_t *m, const cap_t *cp, int count_unfit) {
  int k = gfh_prbs_per_packet(m->jumbo, cp->width);
  int l;
  int i;
  if (k <= 0) return;
  for (l = 0; l < GFH_NLAYER; l++) {
    int stream = cp->carrier * GFH_NLAYER + l;
    const layer_sym_t *ls = lookup(m, GFH_UL, stream, cp->sym);
    if (!ls) continue;
    for (i = 0; i < ls->nsect; i++) {
      const ul_sect_t *s = &ls->list[i];
      int first;
      if (l >= cp->layers || s->start_prb + s->num_prb > cp->prb) {
        if (count_unfit) count_ul(m, stream, GFH_CU_TX_DROP_GRANT, 1);
        continue;
      }
      for (first = s->start_prb; first < s->start_prb + s->num_prb; first += k) {
        ul_pkt_t p;
        int left = s->start_prb + s->num_prb - first;
        p.carrier = cp->carrier;
        p.sym = cp->sym;
        p.section_id = s->section_id;
        p.start_prb = first;
        p.num_prb = left < k ? left : k;
        p.width = cp->width;
        p.vlan = m->eth.vlan_en;
        p.length = frame_length(p.vlan, p.num_prb, cp->width);
        p.deadline = gfh_time_add(gfh_air_time(gfh_sym_add(cp->sym, 1)), m->ul_txwin);
        p.flushed = 0;
        p.oversize = 0;
        push_packet(m, stream, &p);
      }
    }
  }
}

static cap_t *capture_start(gfh_model_t *m, int carrier, uint32_t sym) {
  uint32_t slot = sym / GFH_SYM_PER_SLOT;
  car_cfg_t cfg;
  cap_t *cp;
  if (!m->cap_last_valid || m->cap_last_sym != sym) {
    m->cap_last_valid = 1;
    m->cap_last_sym = sym;
    ul_ended(m, sym);
  }
  cfg = cfg_for_slot(m, carrier, slot);
  cp = &m->cap[m->cap_next];
  m->cap_next = (m->cap_next + 1) % NCAP;
  memset(cp, 0, sizeof(*cp));
  cp->used = 1;
  cp->carrier = carrier;
  cp->sym = sym;
  cp->width = cfg.width;
  cp->prb = cfg.prb;
  cp->layers = cfg.layers;
  make_packets(m, cp, 1);
  return cp;
}

/*
 * Packets whose last PRB has just been captured reach the grant decision. One whose frame, in whole
 * beats, is larger than the bucket in force is dropped there and counted in TX_DROP_GRANT.
 */
static void packets_ready(gfh_model_t *m, const cap_t *cp, int prb) {
  int l;
  int i;
  for (l = 0; l < GFH_NLAYER; l++) {
    int stream = cp->carrier * GFH_NLAYER + l;
    pkt_queue_t *q = queue(m, stream);
    for (i = q->count - 1; i >= 0 && q->pkt[i].sym == cp->sym; i--) {
      ul_pkt_t *p = &q->pkt[i];
      if (p->start_prb + p->num_prb - 1 != prb || p->flushed || p->oversize) continue;
      if (frame_beat_bytes(p->length) > m->bucket) {
        p->oversize = 1;
        count_ul(m, stream, GFH_CU_TX_DROP_GRANT, 1);
      }
    }
  }
}

void gfh_model_ul_rx_beat(gfh_model_t *m, int carrier, uint32_t sym_idx, int beat,
                          const gfh_re_t data[4]) {
  cap_t *cp;
  int prb = beat / GFH_BEATS_PER_PRB;
  int sc = (beat / 2) % GFH_SC;
  int l;
  sym_idx %= GFH_SYMS;
  cp = cap_find(m, carrier, sym_idx);
  if (!cp || beat == 0) {
    if (beat != 0 && !cp) return;
    if (!cp) cp = capture_start(m, carrier, sym_idx);
  }
  if (prb >= cp->prb) return;
  if ((beat & 1) == 0) {
    memcpy(cp->first_half, data, sizeof(cp->first_half));
    return;
  }

  /* combine both halves of the subcarrier */
  {
    gfh_re_t x[GFH_NANT];
    gfh_re_t w[GFH_NLAYER * GFH_NANT];
    gfh_re_t z[GFH_NLAYER];
    memcpy(x, cp->first_half, sizeof(cp->first_half));
    memcpy(x + 4, data, 4 * sizeof(gfh_re_t));
    for (l = 0; l < GFH_NLAYER; l++) {
      const layer_sym_t *ls = lookup(m, GFH_UL, carrier * GFH_NLAYER + l, sym_idx);
      if (ls && ls->alloc[prb])
        gfh_model_weight_row(m, GFH_UL, carrier, ls->beam[prb], w + l * GFH_NANT);
      else
        memset(w + l * GFH_NANT, 0, GFH_NANT * sizeof(gfh_re_t));
    }
    gfh_combine(x, w, z);
    for (l = 0; l < GFH_NLAYER; l++) cp->z[l][sc] = z[l];
  }

  /* compress at the end of the PRB */
  if (sc == GFH_SC - 1) {
    for (l = 0; l < GFH_NLAYER; l++) gfh_compress_prb(cp->width, cp->z[l], cp->bytes[l][prb]);
    cp->done[prb] = 1;
    packets_ready(m, cp, prb);
  }
}

int gfh_model_ul_rx_first(gfh_model_t *m, int carrier, uint32_t sym_idx, int64_t cycle) {
  int before_step = m->step_valid && cycle < m->step_first;
  int queued[GFH_NSTREAM];
  int s;
  int i;
  sym_idx %= GFH_SYMS;

  /* discarded */
  if (!m->locked || cfg_for_slot(m, carrier, sym_idx / GFH_SYM_PER_SLOT).prb == 0 ||
      (before_step && cycle >= m->step_first - 3)) {
    count(m, GFH_C_UL_SYM_DISCARD, 1);
    return 0;
  }

  /* A capture that starts before a step the caller already knows of meets its flush */
  for (s = 0; s < GFH_NSTREAM; s++) queued[s] = m->pkts[s].count;
  if (!cap_find(m, carrier, sym_idx)) capture_start(m, carrier, sym_idx);
  if (before_step)
    for (s = 0; s < GFH_NSTREAM; s++)
      for (i = queued[s]; i < m->pkts[s].count; i++) m->pkts[s].pkt[i].flushed = 1;
  return 1;
}

void gfh_model_ul_rx_discard(gfh_model_t *m) { count(m, GFH_C_UL_SYM_DISCARD, 1); }

void gfh_model_ul_step(gfh_model_t *m, int64_t first_cycle) {
  m->step_valid = 1;
  m->step_first = first_cycle;
  gfh_model_ul_flush(m);
}

int gfh_model_ul_packets(gfh_model_t *m, int stream) { return queue(m, stream)->count; }

int gfh_model_ul_packet_info(gfh_model_t *m, int stream, int index, uint32_t *sym_idx,
                             int *section_id, int *start_prb, int *num_prb, int *width,
                             uint32_t *deadline) {
  pkt_queue_t *q = queue(m, stream);
  ul_pkt_t *p;
  if (index < 0 || index >= q->count) return -1;
  p = &q->pkt[index];
  *sym_idx = p->sym;
  *section_id = p->section_id;
  *start_prb = p->start_prb;
  *num_prb = p->num_prb;
  *width = p->width;
  *deadline = p->deadline;
  if (p->oversize) return 2;
  return p->flushed;
}

int gfh_model_ul_meet_bucket(gfh_model_t *m, int stream, int index) {
  pkt_queue_t *q = queue(m, stream);
  ul_pkt_t *p;
  cap_t *cp;
  int i;
  if (index < 0 || index >= q->count) return 0;
  p = &q->pkt[index];
  cp = cap_find(m, p->carrier, p->sym);
  if (!cp || p->flushed || p->oversize) return 0;
  for (i = p->start_prb; i < p->start_prb + p->num_prb; i++)
    if (!cp->done[i]) return 0;
  if (frame_beat_bytes(p->length) <= m->bucket) return 0;
  p->oversize = 1;
  count_ul(m, stream, GFH_CU_TX_DROP_GRANT, 1);
  return 1;
}

int gfh_model_ul_packet_length(gfh_model_t *m, int stream, int index) {
  pkt_queue_t *q = queue(m, stream);
  if (index < 0 || index >= q->count) return -1;
  return q->pkt[index].length;
}

int gfh_model_ul_packet_frame(gfh_model_t *m, int stream, int index, int seq_id, uint8_t *frame,
                              int frame_size) {
  pkt_queue_t *q = queue(m, stream);
  ul_pkt_t *p;
  cap_t *cp;
  gfh_hdr_t h;
  gfh_eth_t eth;
  uint8_t payload[GFH_FRAME_BUF];
  int nb;
  int i;
  uint32_t slot;
  if (index < 0 || index >= q->count) return -1;
  p = &q->pkt[index];
  cp = cap_find(m, p->carrier, p->sym);
  if (!cp) return -1;
  nb = gfh_prb_bytes(p->width);
  if (p->num_prb * nb > (int)sizeof(payload)) return -1;
  for (i = 0; i < p->num_prb; i++) {
    if (!cp->done[p->start_prb + i]) return -1;
    memcpy(payload + i * nb, cp->bytes[stream % GFH_NLAYER][p->start_prb + i], (size_t)nb);
  }
  slot = p->sym / GFH_SYM_PER_SLOT;
  memset(&h, 0, sizeof(h));
  h.version = 1;
  h.msg_type = GFH_MSG_UL_U;
  h.carrier = (unsigned)stream / GFH_NLAYER;
  h.layer = (unsigned)stream % GFH_NLAYER;
  h.seq_id = (unsigned)seq_id & 0xFF;
  h.frame = slot / 20;
  h.subframe = (slot % 20) / 2;
  h.slot = slot % 2;
  h.start_sym = p->sym % GFH_SYM_PER_SLOT;
  h.num_sym = 1;
  h.section_id = (unsigned)p->section_id;
  h.start_prb = (unsigned)p->start_prb;
  h.num_prb = (unsigned)p->num_prb;
  h.width = (unsigned)p->width;
  eth = m->eth;
  eth.vlan_en = p->vlan;
  return gfh_frame_encode(&eth, &h, payload, p->num_prb * nb, frame, frame_size);
}

int gfh_model_ul_find(gfh_model_t *m, int stream, uint32_t sym_idx, int section_id, int start_prb) {
  pkt_queue_t *q = queue(m, stream);
  int i;
  for (i = q->count - 1; i >= 0; i--) {
    ul_pkt_t *p = &q->pkt[i];
    if (p->sym == sym_idx % GFH_SYMS && p->section_id == section_id && p->start_prb == start_prb)
      return i;
  }
  return -1;
}

/* The testbench calls this when an Ethernet commit that applies to a capture start reached the
   model after it. Only the packets at the tail of the carrier's streams can belong to it. */
void gfh_model_ul_remake(gfh_model_t *m, int carrier, uint32_t sym_idx) {
  cap_t *cp;
  int l;
  sym_idx %= GFH_SYMS;
  cp = cap_find(m, carrier, sym_idx);
  if (!cp) return;
  for (l = 0; l < GFH_NLAYER; l++) {
    pkt_queue_t *q = queue(m, carrier * GFH_NLAYER + l);
    while (q->count > 0 && q->pkt[q->count - 1].sym == sym_idx) q->count--;
  }
  make_packets(m, cp, 0);
}

/* UL section of a free outcome that the block rejected, taken back out of the table */
int gfh_model_ul_late_reject(gfh_model_t *m, int stream, uint32_t slot, int start_sym,
                             int section_id, int start_prb) {
  slot_buf_t *b = st_find(&m->st[GFH_UL], slot % GFH_SLOTS);
  pkt_queue_t *q = queue(m, stream);
  int found = 0;
  int removed = 0;
  int k;
  int i;
  int p;
  if (!b) return -1;

  /* table entries of every symbol */
  for (k = start_sym; k < GFH_SYM_PER_SLOT; k++) {
    layer_sym_t *ls = &b->ls[stream][k];
    for (i = 0; i < ls->nsect; i++)
      if (ls->list[i].section_id == section_id && ls->list[i].start_prb == start_prb) break;
    if (i == ls->nsect) {
      if (k == start_sym) return -1;
      break;
    }
    for (p = start_prb; p < start_prb + ls->list[i].num_prb; p++) ls->alloc[p] = 0;
    ls->list[i] = ls->list[--ls->nsect];
    found++;
  }

  /* packets already made of it */
  for (i = 0, p = 0; i < q->count; i++) {
    const ul_pkt_t *pk = &q->pkt[i];
    if (pk->section_id == section_id && pk->sym / GFH_SYM_PER_SLOT == slot % GFH_SLOTS &&
        (int)(pk->sym % GFH_SYM_PER_SLOT) >= start_sym &&
        (int)(pk->sym % GFH_SYM_PER_SLOT) < start_sym + found) {
      removed++;
      continue;
    }
    q->pkt[p++] = *pk;
  }
  q->count = p;
  count(m, GFH_C_UL_REJ_LATE, 1);
  return removed;
}

void gfh_model_ul_flush(gfh_model_t *m) {
  int s;
  int i;
  for (s = 0; s < GFH_NSTREAM; s++)
    for (i = 0; i < m->pkts[s].count; i++)
      if (!m->pkts[s].pkt[i].oversize) m->pkts[s].pkt[i].flushed = 1;
}

/* RECEIVED FRAMES */
static int fields_bad(const gfh_hdr_t *h) {
  int uplane = h->msg_type == GFH_MSG_DL_U;
  if (h->version != 1) return 1;
  if (h->subframe > 9 || h->slot > 1) return 1;
  if (h->start_sym > 13 || h->num_sym < 1 || h->start_sym + h->num_sym > 14) return 1;
  if (uplane && h->num_sym != 1) return 1;
  if (h->section_rsvd != 0 || h->rsvd != 0 || h->beam_rsvd != 0) return 1;
  if (h->start_prb > 272 || h->num_prb < 1 || h->num_prb > 273) return 1;
  if (h->width < 8 || h->width > 16) return 1;
  if (uplane && h->beam_id != 0) return 1;
  return 0;
}

int gfh_model_rx_frame(gfh_model_t *m, const uint8_t *frame, int len, uint32_t arrival) {
  gfh_hdr_t h;
  unsigned ethertype;
  int off;
  int stream;
  int dl;
  int plane;
  uint32_t slot;
  car_cfg_t cfg;
  int expect_len;

  if (len > GFH_MAX_FRAME) {
    count(m, GFH_C_ING_DROP, 1);
    return GFH_RX_ING_DROP;
  }
  count(m, GFH_C_RX_FRAMES, 1);

  off = gfh_frame_locate(frame, len, &ethertype);
  if (len >= 14 && ethertype != m->eth.ethertype) {
    count(m, GFH_C_NOT_FOR_US, 1);
    return GFH_RX_NOT_FOR_US;
  }
  if (off < 0) {
    count(m, GFH_C_MALFORMED, 1);
    return GFH_RX_MALFORMED;
  }
  gfh_hdr_unpack(frame + off, &h);
  if (h.stream_rsvd != 0 || h.msg_type > GFH_MSG_DL_U) {
    count(m, GFH_C_MALFORMED, 1);
    return GFH_RX_MALFORMED;
  }
  stream = (int)(h.carrier * GFH_NLAYER + h.layer);
  dl = h.msg_type != GFH_MSG_UL_C;

  /* A disabled carrier has no prb or width to check against, so its frames fall to not-for-us */
  slot = h.frame * 20 + h.subframe * 2 + h.slot;
  cfg = cfg_for_slot(m, (int)h.carrier, slot % GFH_SLOTS);
  expect_len = off + 16 + (h.msg_type == GFH_MSG_DL_U ? (int)h.num_prb * gfh_prb_bytes((int)h.width) : 0);
  if (expect_len < 60) expect_len = 60;
  if (fields_bad(&h) || len != expect_len ||
      (cfg.prb > 0 && ((int)(h.start_prb + h.num_prb) > cfg.prb || (int)h.width != cfg.width))) {
    count(m, dl ? GFH_C_DL_STREAM + 8 * stream + GFH_CD_MALFORMED : GFH_C_UL_STREAM + 4 * stream + GFH_CU_MALFORMED, 1);
    return GFH_RX_MALFORMED_STREAM;
  }
  if (cfg.prb == 0 || (int)h.layer >= cfg.layers) {
    count(m, GFH_C_NOT_FOR_US, 1);
    return GFH_RX_NOT_FOR_US;
  }

  /* sequence */
  plane = h.msg_type == GFH_MSG_DL_C ? 0 : (h.msg_type == GFH_MSG_DL_U ? 1 : 2);
  if (m->seq_seen[stream][plane] && h.seq_id != m->seq_expect[stream][plane]) {
    uint32_t gap = (h.seq_id - m->seq_expect[stream][plane]) & 0xFF;
    if (plane == 0) count_dl(m, stream, GFH_CD_SEQ_GAP_C, gap);
    if (plane == 1) count_dl(m, stream, GFH_CD_SEQ_GAP_U, gap);
    if (plane == 2) count(m, GFH_C_UL_STREAM + 4 * stream + GFH_CU_SEQ_GAP_C, gap);
  }
  m->seq_seen[stream][plane] = 1;
  m->seq_expect[stream][plane] = (h.seq_id + 1) & 0xFF;

  if (h.msg_type != GFH_MSG_DL_U) {
    if (m->hold_sections) {
      held_put(m, dl ? GFH_DL : GFH_UL, stream, slot, (int)h.start_sym, (int)h.num_sym,
               (int)h.section_id, (int)h.start_prb, (int)h.num_prb, (int)h.width);
      return GFH_RX_HELD;
    }
    if (!dl) gfh_model_ul_time(m, arrival);
    gfh_model_section_add(m, dl ? GFH_DL : GFH_UL, stream, slot, (int)h.start_sym, (int)h.num_sym,
                          (int)h.section_id, (int)h.start_prb, (int)h.num_prb, (int)h.width,
                          (int)h.beam_id, arrival);
  } else {
    int nb = gfh_prb_bytes((int)h.width);
    int overflow = 0;
    unsigned i;
    uint32_t sym = slot * GFH_SYM_PER_SLOT + h.start_sym;
    for (i = 0; i < h.num_prb; i++) {
      gfh_re_t re[GFH_SC];
      overflow |= gfh_decompress_prb((int)h.width, frame + off + 16 + (int)i * nb, re);
      gfh_model_uplane_prb(m, stream, sym, (int)(h.start_prb + i), arrival, re);
    }
    if (overflow) count_dl(m, stream, GFH_CD_MALFORMED, 1);
  }
  return GFH_RX_ACCEPT;
}

/* CONFIGURATION */
void gfh_model_cfg_carrier(gfh_model_t *m, int carrier, int prb, int layers, int width,
                           int eff_slot) {
  car_sched_t *s = &m->car[carrier];
  car_cfg_t c;
  c.prb = prb;
  c.layers = layers;
  c.width = width;
  if (eff_slot < 0) {
    s->old_cfg = c;
    s->new_cfg = c;
    s->pending = 0;
  } else {
    s->old_cfg = s->new_cfg;
    s->new_cfg = c;
    s->eff_slot = (uint32_t)eff_slot % GFH_SLOTS;
    s->pending = 1;
  }
}

void gfh_model_cfg_windows(gfh_model_t *m, uint32_t dl_open_ns, uint32_t dl_close_ns,
                           uint32_t dl_playout_ns, uint32_t ul_open_ns, uint32_t ul_close_ns,
                           uint32_t ul_txwin_ns, uint32_t ul_guard_ns) {
  m->dl_open = gfh_ns_to_cycles(dl_open_ns);
  m->dl_close = gfh_ns_to_cycles(dl_close_ns);
  m->dl_playout = gfh_ns_to_cycles(dl_playout_ns);
  m->ul_open = gfh_ns_to_cycles(ul_open_ns);
  m->ul_close = gfh_ns_to_cycles(ul_close_ns);
  m->ul_txwin = gfh_ns_to_cycles(ul_txwin_ns);
  m->ul_guard = gfh_ns_to_cycles(ul_guard_ns);
}

void gfh_model_cfg_eth(gfh_model_t *m, unsigned ethertype, int vlan_en, unsigned vlan_tci,
                       int jumbo, uint64_t dst_mac, uint64_t src_mac) {
  m->eth.ethertype = ethertype & 0xFFFF;
  m->eth.vlan_en = vlan_en;
  m->eth.vlan_tci = vlan_tci & 0xFFFF;
  m->eth.dst_mac = dst_mac & 0xFFFFFFFFFFFFull;
  m->eth.src_mac = src_mac & 0xFFFFFFFFFFFFull;
  m->jumbo = jumbo;
}

void gfh_model_cfg_bucket(gfh_model_t *m, uint32_t bucket_bytes) { m->bucket = bucket_bytes; }

void gfh_model_set_locked(gfh_model_t *m, int locked) { m->locked = locked; }

void gfh_model_hold_sections(gfh_model_t *m, int hold) { m->hold_sections = hold; }

/* LIFETIME */
void gfh_model_reset(gfh_model_t *m) {
  int s;
  int c;
  for (s = 0; s < GFH_NSTREAM; s++) free(m->pkts[s].pkt);
  memset(m, 0, sizeof(*m));
  for (c = 0; c < GFH_NCARRIER; c++) {
    m->car[c].new_cfg.prb = 0;
    m->car[c].new_cfg.layers = 4;
    m->car[c].new_cfg.width = 9;
    m->car[c].old_cfg = m->car[c].new_cfg;
  }
  m->eth.ethertype = GFH_ETHERTYPE_DEFAULT;
  m->bucket = GFH_BUCKET_DEFAULT;
}

gfh_model_t *gfh_model_new(void) {
  gfh_model_t *m = (gfh_model_t *)calloc(1, sizeof(gfh_model_t));
  if (m) gfh_model_reset(m);
  return m;
}

void gfh_model_free(gfh_model_t *m) {
  int s;
  if (!m) return;
  for (s = 0; s < GFH_NSTREAM; s++) free(m->pkts[s].pkt);
  free(m);
}

/* COUNTERS */
int gfh_model_counter_known(int index) {
  if (index >= GFH_C_DL_STREAM && index < GFH_C_UL_STREAM) return 1;
  if (index >= GFH_C_UL_STREAM && index < GFH_NCNT) {
    int offset = (index - GFH_C_UL_STREAM) % 4;
    return offset == GFH_CU_MALFORMED || offset == GFH_CU_SEQ_GAP_C;
  }
  switch (index) {
    case GFH_C_NOT_FOR_US:
    case GFH_C_MALFORMED:
    case GFH_C_DL_REJ_SLOT:
    case GFH_C_DL_REJ_LATE:
    case GFH_C_DL_REJ_OVERLAP:
    case GFH_C_DL_REJ_FULL:
    case GFH_C_UL_REJ_SLOT:
    case GFH_C_UL_REJ_LATE:
    case GFH_C_UL_REJ_OVERLAP:
    case GFH_C_UL_REJ_FULL:
    case GFH_C_DL_REJ_RANGE:
    case GFH_C_UL_REJ_RANGE:
      return 1;
    default:
      return 0;
  }
}

uint32_t gfh_model_counter(gfh_model_t *m, int index) {
  return index >= 0 && index < GFH_NCNT ? m->cnt[index] : 0;
}
