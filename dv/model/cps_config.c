#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cps_model_int.h"

/* FIELD TYPES */
static uint32_t def_rw[CM_MAX_PORTS][CM_FUNC_DW];    /* RW and RWS */
static uint32_t def_rw1c[CM_MAX_PORTS][CM_FUNC_DW];  /* RW1C and RW1CS */
static uint32_t def_rwa[CM_MAX_PORTS][CM_FUNC_DW];
static uint32_t def_rw1ca[CM_MAX_PORTS][CM_FUNC_DW];
static uint32_t def_keep[CM_MAX_PORTS][CM_FUNC_DW];  /* kept by a hot reset */
static uint32_t def_dyn[CM_MAX_PORTS][CM_FUNC_DW];   /* follows the link */
static uint32_t def_reset[CM_MAX_PORTS][CM_FUNC_DW];

#define UE_BITS 0x00571000u
#define UE_POISONED 12
#define UE_UNEXPECTED 16
#define UE_OVERFLOW 17
#define UE_MALFORMED 18
#define UE_UR 20
#define UE_INTERNAL 22

/* FEP and header log ownership, for the order of overlapping errors */
static cm_cycle_t fep_lo[CM_MAX_PORTS], fep_hi[CM_MAX_PORTS];
static int fep_doubt[CM_MAX_PORTS]; /* the log may hold another header than the model's */

static void field(int fn, int off, int lo, int hi, const char *type, uint32_t reset) {
  uint32_t mask = (hi == 31 ? 0xffffffffu : ((1u << (hi + 1)) - 1u)) & ~((1u << lo) - 1u);
  int dw = off >> 2;

  def_reset[fn][dw] |= (reset << lo) & mask;
  if (!strcmp(type, "RW")) def_rw[fn][dw] |= mask;
  else if (!strcmp(type, "RWS")) def_rw[fn][dw] |= mask, def_keep[fn][dw] |= mask;
  else if (!strcmp(type, "RW1C")) def_rw1c[fn][dw] |= mask;
  else if (!strcmp(type, "RW1CS")) def_rw1c[fn][dw] |= mask, def_keep[fn][dw] |= mask;
  else if (!strcmp(type, "ROS")) def_keep[fn][dw] |= mask;
  else if (!strcmp(type, "RWA")) def_rwa[fn][dw] |= mask, def_keep[fn][dw] |= mask;
  else if (!strcmp(type, "RW1CA")) def_rw1ca[fn][dw] |= mask, def_keep[fn][dw] |= mask;
  else if (!strcmp(type, "DYN")) def_dyn[fn][dw] |= mask;
}

static void define_function(int fn) {
  int upstream = fn == 0;

  /* TYPE 1 HEADER */
  field(fn, 0x000, 0, 15, "RO", 0xca05);
  field(fn, 0x000, 16, 31, "RO", cm.device_id);
  field(fn, 0x004, 0, 2, "RW", 0);
  field(fn, 0x004, 6, 6, "RW", 0);
  field(fn, 0x004, 8, 8, "RW", 0);
  field(fn, 0x004, 20, 20, "RO", 1);
  field(fn, 0x004, 31, 31, "RW1C", 0);
  field(fn, 0x008, 8, 31, "RO", 0x060400);
  field(fn, 0x00c, 0, 7, "RW", 0);
  field(fn, 0x00c, 16, 23, "RO", 0x01);
  field(fn, 0x018, 0, 23, "RW", 0);
  field(fn, 0x01c, 0, 3, "RO", 1);
  field(fn, 0x01c, 4, 7, "RW", 0);
  field(fn, 0x01c, 8, 11, "RO", 1);
  field(fn, 0x01c, 12, 15, "RW", 0);
  field(fn, 0x020, 4, 15, "RW", 0);
  field(fn, 0x020, 20, 31, "RW", 0);
  field(fn, 0x024, 0, 3, "RO", 1);
  field(fn, 0x024, 4, 15, "RW", 0);
  field(fn, 0x024, 16, 19, "RO", 1);
  field(fn, 0x024, 20, 31, "RW", 0);
  field(fn, 0x028, 0, 31, "RW", 0);
  field(fn, 0x02c, 0, 31, "RW", 0);
  field(fn, 0x030, 0, 31, "RW", 0);
  field(fn, 0x034, 0, 7, "RO", 0x40);
  field(fn, 0x03c, 0, 7, "RW", 0);
  field(fn, 0x03c, 16, 17, "RW", 0);
  if (!upstream) field(fn, 0x03c, 22, 22, "RW", 0);

  /* POWER MANAGEMENT */
  field(fn, 0x040, 0, 7, "RO", 0x01);
  field(fn, 0x040, 8, 15, "RO", 0x50);
  field(fn, 0x040, 16, 31, "RO", 0x0003);
  field(fn, 0x044, 0, 1, "RW", 0);
  field(fn, 0x044, 3, 3, "RO", 1);

  /* PCI EXPRESS */
  field(fn, 0x050, 0, 7, "RO", 0x10);
  field(fn, 0x050, 16, 19, "RO", 2);
  field(fn, 0x050, 20, 23, "RO", upstream ? 5 : 6);
  field(fn, 0x054, 0, 31, "RO", 0x00008022);
  field(fn, 0x058, 0, 3, "RW", 0);
  field(fn, 0x058, 5, 8, "RW", 0);
  field(fn, 0x058, 16, 19, "RW1C", 0);
  field(fn, 0x05c, 0, 3, "RO", 4);
  field(fn, 0x05c, 4, 9, "RO", (uint32_t)cm.max_width);
  field(fn, 0x05c, 10, 11, "RO", 2);
  field(fn, 0x05c, 15, 17, "RO", 2);
  field(fn, 0x05c, 20, 20, "RO", 1);
  field(fn, 0x05c, 22, 22, "RO", 1);
  field(fn, 0x05c, 24, 31, "RO", (uint32_t)fn);
  field(fn, 0x060, 0, 1, "RW", 0);
  field(fn, 0x060, 6, 7, "RW", 0);
  field(fn, 0x060, 16, 25, "DYN", 0);
  field(fn, 0x060, 27, 27, "DYN", 0);
  field(fn, 0x060, 29, 29, "DYN", 0);
  field(fn, 0x074, 0, 31, "RO", 0x00010040);
  field(fn, 0x07c, 1, 7, "RO", 0x0f);
  field(fn, 0x080, 0, 3, "RO", 4);

  /* AER */
  field(fn, 0x100, 0, 15, "RO", 0x0001);
  field(fn, 0x100, 16, 19, "RO", 2);
  field(fn, 0x100, 20, 31, "RO", upstream ? 0x140 : 0);
  for (int bit = 0; bit < 32; bit++) {
    if (!((UE_BITS >> bit) & 1)) continue;
    field(fn, 0x104, bit, bit, "RW1CS", 0);
    field(fn, 0x108, bit, bit, "RWS", (0x00400000u >> bit) & 1);
    field(fn, 0x10c, bit, bit, "RWS", (0x00460000u >> bit) & 1);
  }
  field(fn, 0x110, 13, 13, "RW1CS", 0);
  field(fn, 0x114, 13, 13, "RWS", 1);
  field(fn, 0x118, 0, 4, "ROS", 0);
  for (int off = 0x11c; off <= 0x128; off += 4) field(fn, off, 0, 31, "ROS", 0);

  /* VENDOR CAPABILITY */
  if (upstream) {
    field(fn, 0x140, 0, 15, "RO", 0x000b);
    field(fn, 0x140, 16, 19, "RO", 1);
    field(fn, 0x144, 0, 15, "RO", 0x0001);
    field(fn, 0x144, 20, 31, "RO", 0x0c0);
    field(fn, 0x148, 1, 7, "RW", 0xc0 >> 1);
    field(fn, 0x148, 8, 8, "RO", 1);
    field(fn, 0x148, 9, 15, "RW", 0x7f);
    field(fn, 0x14c, 0, cm.nports - 1, "RW", (1u << cm.nports) - 1u);
    field(fn, 0x150, 0, 2, "RW1CA", 0);
    field(fn, 0x154, 0, 2, "RWA", 0);
    field(fn, 0x1a0, 0, cm.nports - 1, "RW1CA", 0);
    field(fn, 0x1a4, 0, 6, "RWA", 0);
    field(fn, 0x1a4, 8, 8, "RWA", 0);
    field(fn, 0x1a4, 9, 9, "RO", 0);
    for (int off = 0x1a8; off <= 0x1b0; off += 4) field(fn, off, 0, 31, "ROS", 0);

    /* LINK POWER MANAGEMENT */
    field(fn, 0x200, 0, 15, "RO", 0x000b);
    field(fn, 0x200, 16, 19, "RO", 1);
    field(fn, 0x204, 0, 15, "RO", 0x0002);
    field(fn, 0x204, 20, 31, "RO", 0x018);
    field(fn, 0x208, 0, cm.nports - 1, "RW", 0);
    field(fn, 0x20c, 0, 19, "RW", 0x01000);
    field(fn, 0x210, 0, 15, "RW", 0x1770);
  }
}

/* RESET */
void cm_cfg_reset(int hot) {
  static int defined = -1;

  if (defined != cm.small) {
    memset(def_rw, 0, sizeof(def_rw));
    memset(def_rw1c, 0, sizeof(def_rw1c));
    memset(def_rwa, 0, sizeof(def_rwa));
    memset(def_rw1ca, 0, sizeof(def_rw1ca));
    memset(def_keep, 0, sizeof(def_keep));
    memset(def_dyn, 0, sizeof(def_dyn));
    memset(def_reset, 0, sizeof(def_reset));
    for (int fn = 0; fn < cm.nports; fn++) define_function(fn);
    defined = cm.small;
  }
  for (int fn = 0; fn < cm.nports; fn++) {
    for (int dw = 0; dw < CM_FUNC_DW; dw++) {
      uint32_t keep = hot ? def_keep[fn][dw] : 0;
      cm.reg[fn][dw] = (cm.reg[fn][dw] & keep) | (def_reset[fn][dw] & ~keep);
    }
    fep_lo[fn] = fep_hi[fn] = -1;
    fep_doubt[fn] = 0;
  }
  cm.capture_id = 0;

  /* changes still open in the registers that a hot reset keeps stay open */
  {
    int kept = 0;
    for (int i = 0; i < cm.njournal && hot; i++) {
      cm_journal_t entry = cm.journal[i];
      entry.mask &= def_keep[entry.fn][entry.off >> 2];
      entry.bits &= entry.mask;
      if (entry.mask) cm.journal[kept++] = entry;
    }
    cm.njournal = kept;
  }
}

int cm_cfg_event_register(int fn, int off) {
  switch (off) {
    case 0x004:
    case 0x058:
    case 0x104:
    case 0x110:
    case 0x118:
    case 0x11c:
    case 0x120:
    case 0x124:
    case 0x128: return 1;
    case 0x150:
    case 0x1a0:
    case 0x1a4:
    case 0x1a8:
    case 0x1ac:
    case 0x1b0: return fn == 0;
    default: return 0;
  }
}

int cm_cfg_routing_offset(int fn, int off) {
  switch (off) {
    case 0x004:
    case 0x018:
    case 0x01c:
    case 0x020:
    case 0x024:
    case 0x028:
    case 0x02c:
    case 0x030:
    case 0x03c:
    case 0x044:
    case 0x058: return 1;
    case 0x148:
    case 0x14c: return fn == 0;
    default: return 0;
  }
}

/* READ */
uint32_t cm_cfg_read(int fn, int off) {
  uint32_t value = cm.reg[fn][off >> 2];
  if (off == 0x060 && cm.link_up[fn]) value |= 4u << 16 | (uint32_t)cm.max_width << 20 | 1u << 29;
  return value;
}

/* JOURNAL */
static cm_journal_t *journal_add(int fn, int off, uint32_t mask, uint32_t bits, cm_cycle_t lo, cm_cycle_t hi,
                                 int write_id) {
  cm_journal_t *entry;
  if (!mask) return NULL;
  if (cm.njournal == cm.journal_size) {
    cm.journal_size = cm.journal_size ? 2 * cm.journal_size : 1024;
    cm.journal = (cm_journal_t *)realloc(cm.journal, (size_t)cm.journal_size * sizeof(cm_journal_t));
  }
  entry = &cm.journal[cm.njournal++];
  entry->fn = fn;
  entry->off = off;
  entry->mask = mask;
  entry->bits = bits & mask;
  entry->lo = lo;
  entry->hi = hi;
  entry->write_id = write_id;
  entry->link_write = 0;
  entry->seq = ++cm.journal_seq;
  return entry;
}

uint64_t cm_journal_mark(void) { return cm.journal_seq; }

void cm_journal_close(int write_id, cm_cycle_t cycle) {
  for (int i = 0; i < cm.njournal; i++)
    if (cm.journal[i].write_id == write_id && cm.journal[i].hi == CM_INF) cm.journal[i].hi = cycle;
}

/* an open entry closed by the next write to one register: write_id is -(register key) */
static int register_key(int fn, int off) { return -(2 + fn * CM_FUNC_DW + (off >> 2)); }

static void close_on_write(int fn, int off, cm_cycle_t cycle) { cm_journal_close(register_key(fn, off), cycle); }

void cm_journal_prune(void) {
  cm_cycle_t oldest = cm.now - 4 * CM_READ_DEFER;
  int kept = 0;
  for (int i = 0; i < cm.nreads; i++)
    if (cm.reads[i].lo - CM_READ_DEFER < oldest) oldest = cm.reads[i].lo - CM_READ_DEFER;
  for (int i = 0; i < cm.njournal; i++)
    if (cm.journal[i].hi >= oldest) cm.journal[kept++] = cm.journal[i];
  cm.njournal = kept;
}

uint32_t cm_cfg_uncertain(int fn, int off, cm_cycle_t lo, cm_cycle_t hi, int link_mark) {
  uint32_t mask = 0;
  for (int i = 0; i < cm.njournal; i++) {
    const cm_journal_t *entry = &cm.journal[i];
    if (entry->fn != fn || entry->off != off) continue;
    /* the register port serves the link's requests in order */
    if (entry->link_write && entry->write_id <= link_mark) continue;
    if (entry->lo <= hi && entry->hi >= lo) mask |= entry->mask;
  }
  if (off == 0x060) mask |= 1u << 27; /* recovery is not visible to the model */
  if (fn == 0 && off == 0x214) mask = 0xffffffffu; /* power status follows the links; the test checks it */
  return mask;
}

/* later news of changes that certainly came before the access */
static uint32_t correct_snapshot(int fn, int off, uint32_t value, cm_cycle_t lo, uint64_t after_seq,
                                 uint64_t before_seq) {
  for (int i = 0; i < cm.njournal; i++) {
    const cm_journal_t *entry = &cm.journal[i];
    if (entry->fn != fn || entry->off != off || entry->seq <= after_seq || entry->seq > before_seq) continue;
    if (entry->hi < lo) value = (value & ~entry->mask) | entry->bits;
  }
  return value;
}

/* WRITE */
void cm_cfg_write(int fn, int off, uint32_t data, uint32_t byte_en, int from_apb, cm_cycle_t lo, cm_cycle_t hi,
                  int write_id) {
  int dw = off >> 2;
  uint32_t byte_mask = 0, old = cm.reg[fn][dw], value, writable, clear;

  for (int b = 0; b < 4; b++)
    if ((byte_en >> b) & 1) byte_mask |= 0xffu << (8 * b);
  writable = (def_rw[fn][dw] | (from_apb ? def_rwa[fn][dw] : 0)) & byte_mask;
  clear = (def_rw1c[fn][dw] | (from_apb ? def_rw1ca[fn][dw] : 0)) & byte_mask & data;
  if (cm.upstream_down) {
    writable &= def_keep[fn][dw];
    clear &= def_keep[fn][dw];
  }

  value = (old & ~writable) | (data & writable);
  value &= ~clear;
  if (off == 0x044 && (writable & 3u)) {
    uint32_t state = data & 3u;
    if (state == 1 || state == 2) value = (value & ~3u) | (old & 3u);
  }
  cm.reg[fn][dw] = value;

  close_on_write(fn, off, lo);
  {
    cm_journal_t *entry = journal_add(fn, off, old ^ value, value, lo, hi, write_id);
    if (entry) entry->link_write = !from_apb;
  }
  if (clear) {
    /* a clear is noted even when the bits were already zero, for events that race it */
    cm_journal_t *entry = journal_add(fn, off, clear, 0, lo, hi, write_id);
    if (entry) entry->link_write = !from_apb;
  }
}

/* IDENTITY */
uint32_t cm_cfg_function_id(int fn) {
  if (fn == 0) return cm.capture_id;
  return ((cm.reg[0][0x018 >> 2] >> 8) & 0xffu) << 8 | (uint32_t)(fn - 1) << 3;
}

void cm_cfg_route_regs(cm_route_regs_t *regs) {
  memset(regs, 0, sizeof(*regs));
  for (int fn = 0; fn < cm.nports; fn++) {
    const uint32_t *r = cm.reg[fn];
    cm_bridge_t *b = &regs->bridge[fn];
    uint32_t command = r[0x004 >> 2], bus = r[0x018 >> 2], io = r[0x01c >> 2], io_upper = r[0x030 >> 2];
    uint32_t mem = r[0x020 >> 2], pref = r[0x024 >> 2];
    uint32_t mps = (r[0x058 >> 2] >> 5) & 7u;

    b->io_en = command & 1;
    b->mem_en = (command >> 1) & 1;
    b->bme = (command >> 2) & 1;
    b->pri = bus & 0xff;
    b->sec = (bus >> 8) & 0xff;
    b->sub = (bus >> 16) & 0xff;
    b->io_base = (uint64_t)(io_upper & 0xffff) << 16 | (uint64_t)((io >> 4) & 0xf) << 12;
    b->io_limit = (uint64_t)(io_upper >> 16) << 16 | (uint64_t)((io >> 12) & 0xf) << 12 | 0xfff;
    b->mem_base = (uint64_t)((mem >> 4) & 0xfff) << 20;
    b->mem_limit = (uint64_t)((mem >> 20) & 0xfff) << 20 | 0xfffff;
    b->pref_base = (uint64_t)r[0x028 >> 2] << 32 | (uint64_t)((pref >> 4) & 0xfff) << 20;
    b->pref_limit = (uint64_t)r[0x02c >> 2] << 32 | (uint64_t)((pref >> 20) & 0xfff) << 20 | 0xfffff;
    b->d3hot = (r[0x044 >> 2] & 3u) == 3;
    b->serr = (command >> 8) & 1;
    b->bridge_serr = (r[0x03c >> 2] >> 17) & 1;
    b->mps_bytes = 128 << (mps > 2 ? 2 : mps);
  }
  regs->tc_vc1 = cm.reg[0][0x148 >> 2] & 0xff;
  regs->tc_en = (cm.reg[0][0x148 >> 2] >> 8) & 0xff;
  regs->vc1_en = cm.reg[0][0x14c >> 2] & ((1u << cm.nports) - 1u);
}

/* ERROR RECORDING */
static void set_bits(int fn, int off, uint32_t bits, cm_cycle_t lo, cm_cycle_t hi, int write_id) {
  int dw = off >> 2;
  uint32_t old = cm.reg[fn][dw];

  cm.reg[fn][dw] = old | bits;
  journal_add(fn, off, (old | bits) ^ old, old | bits, lo, hi, write_id);

  /* A clear that met this event inside its window may have come before or after it. */
  for (int i = 0; i < cm.njournal; i++) {
    const cm_journal_t *entry = &cm.journal[i];
    if (entry->fn == fn && entry->off == off && (entry->mask & bits & ~entry->bits) && entry->lo <= hi &&
        entry->hi >= lo && entry->write_id >= 0) {
      journal_add(fn, off, entry->mask & bits & ~entry->bits, 0, lo, CM_INF, register_key(fn, off));
      break;
    }
  }
}

/* A register that the switch changes on its own: a new value, or bits left open */
void cm_cfg_event_value(int fn, int off, uint32_t value, cm_cycle_t lo, cm_cycle_t hi, int write_id) {
  uint32_t old = cm.reg[fn][off >> 2];
  cm.reg[fn][off >> 2] = value;
  journal_add(fn, off, old ^ value, value, lo, hi, write_id);
}

void cm_cfg_event_bits(int fn, int off, uint32_t bits, cm_cycle_t lo, cm_cycle_t hi, int write_id) {
  set_bits(fn, off, bits, lo, hi, write_id);
}

void cm_cfg_event_open(int fn, int off, uint32_t mask, cm_cycle_t lo, cm_cycle_t hi, int write_id) {
  journal_add(fn, off, mask, cm.reg[fn][off >> 2], lo, hi, write_id);
}

/* ERROR MESSAGES
 * The enables are taken as they stand when the error is recorded. The message is
 * optional only when a write of one of them may have been served while the error
 * may have been recorded, from lo to hi. */
static void message_cause(int fn, int bit, cm_cycle_t lo, cm_cycle_t hi, int certain) {
  const uint32_t *r = cm.reg[fn], *up = cm.reg[0];
  int severe = (r[0x10c >> 2] >> bit) & 1;
  int masked = (r[0x108 >> 2] >> bit) & 1;
  uint32_t control = r[0x058 >> 2], command = r[0x004 >> 2];
  int kind = bit == UE_POISONED && !severe ? CM_MSG_COR : severe ? CM_MSG_FATAL : CM_MSG_NONFATAL;
  int allowed, open = 0;
  cm_cycle_t from = lo;

  if (kind == CM_MSG_COR) allowed = !((r[0x114 >> 2] >> 13) & 1) && (control & 1u);
  else if (kind == CM_MSG_NONFATAL) allowed = !masked && (((control >> 1) & 1u) || ((command >> 8) & 1u));
  else allowed = !masked && (((control >> 2) & 1u) || ((command >> 8) & 1u));
  if (bit == UE_UR && !severe) allowed = allowed && ((control >> 3) & 1u);
  if (fn > 0) allowed = allowed && ((up[0x03c >> 2] >> 17) & 1u) && (kind == CM_MSG_COR || ((up[0x004 >> 2] >> 8) & 1u));

  open |= (cm_cfg_uncertain(fn, 0x058, from, hi, 0) & 0xfu) != 0;
  open |= (cm_cfg_uncertain(fn, 0x004, from, hi, 0) & 0x100u) != 0;
  open |= (cm_cfg_uncertain(fn, 0x108, from, hi, 0) >> bit) & 1u;
  open |= (cm_cfg_uncertain(fn, 0x10c, from, hi, 0) >> bit) & 1u;
  open |= (cm_cfg_uncertain(fn, 0x114, from, hi, 0) >> 13) & 1u;
  if (fn > 0) {
    open |= (cm_cfg_uncertain(0, 0x03c, from, hi, 0) >> 17) & 1u;
    open |= (cm_cfg_uncertain(0, 0x004, from, hi, 0) >> 8) & 1u;
  }
  if (allowed || open) cm_msg_error_cause(cm_cfg_function_id(fn), kind, lo, certain && allowed && !open);
}

void cm_cfg_record_error(int fn, int bit, const uint32_t *hdr, cm_cycle_t lo, cm_cycle_t hi, int write_id) {
  uint32_t *r = cm.reg[fn];
  uint32_t mask = r[0x108 >> 2], severity = r[0x10c >> 2];
  int advisory = bit == UE_POISONED && !((severity >> bit) & 1);
  int fep = (int)(r[0x118 >> 2] & 0x1f);
  int fep_valid = (r[0x104 >> 2] >> fep) & 1;
  int doubtful = write_id == -1;
  int log_key = register_key(fn, 0x11c);

  message_cause(fn, bit, lo, hi, write_id != -1);

  /* write_id -1: the outcome itself is uncertain, so the bits stay open until software clears them */
  if (write_id == -1) write_id = register_key(fn, 0x104);

  set_bits(fn, 0x104, 1u << bit, lo, hi, write_id);
  if (advisory) {
    set_bits(fn, 0x110, 1u << 13, lo, hi, write_id);
    set_bits(fn, 0x058, 1u << 16, lo, hi, write_id);
    if (!((r[0x114 >> 2] >> 13) & 1)) set_bits(0, 0x150, 1u << 2, lo, hi, write_id);
  } else {
    set_bits(fn, 0x058, ((severity >> bit) & 1) ? 1u << 18 : 1u << 17, lo, hi, write_id);
    if (bit == UE_UR) set_bits(fn, 0x058, 1u << 19, lo, hi, write_id);
    if (!((mask >> bit) & 1)) set_bits(0, 0x150, 1u << 1, lo, hi, write_id);
  }
  if (bit == UE_POISONED) set_bits(fn, 0x004, 1u << 31, lo, hi, write_id);
  if (bit == UE_INTERNAL) set_bits(0, 0x150, 1u, lo, hi, write_id);

  if (!((mask >> bit) & 1)) {
    if (!fep_valid) {
      int hdr4 = (hdr[0] >> 29) & 1;
      uint32_t log[4];
      log[0] = hdr[0];
      log[1] = hdr[1];
      log[2] = hdr[2];
      log[3] = hdr4 ? hdr[3] : 0;
      /* An error that may not have happened leaves the log open until a certain one
       * replaces it, because clearing its status bit does not undo the log. */
      if (!doubtful) cm_journal_close(log_key, lo);
      for (int i = 0; i < 4; i++) {
        uint32_t old = r[(0x11c >> 2) + i];
        r[(0x11c >> 2) + i] = log[i];
        if (doubtful) journal_add(fn, 0x11c + 4 * i, 0xffffffffu, log[i], lo, CM_INF, log_key);
        else journal_add(fn, 0x11c + 4 * i, old ^ log[i], log[i], lo, hi, write_id);
      }
      {
        uint32_t old = r[0x118 >> 2];
        r[0x118 >> 2] = (uint32_t)bit;
        if (doubtful) journal_add(fn, 0x118, 0x1fu, (uint32_t)bit, lo, CM_INF, log_key);
        else journal_add(fn, 0x118, old ^ (uint32_t)bit, (uint32_t)bit, lo, hi, write_id);
      }
      fep_lo[fn] = lo;
      fep_hi[fn] = hi;
      fep_doubt[fn] = doubtful;
    } else if (fep_hi[fn] >= lo) {
      /* The error that holds the log may have come second, so the log is open until cleared,
       * or until a certain error replaces it when either of the two may not have happened. */
      int key = doubtful || fep_doubt[fn] ? log_key : register_key(fn, 0x104);
      for (int off = 0x118; off <= 0x128; off += 4)
        journal_add(fn, off, off == 0x118 ? 0x1fu : 0xffffffffu, 0, lo, CM_INF, key);
    }
  }
}

void cm_cfg_link_event(int port, cm_cycle_t cycle) {
  journal_add(port, 0x060, def_dyn[port][0x060 >> 2], 0, cycle - CM_LINK_FLUX, cycle + CM_LINK_FLUX, 0);
}

/* READ CHECKS */
static void read_text(char *text, int size, int fn, int off, uint32_t seen, uint32_t predicted, uint32_t care,
                      const char *what) {
  snprintf(text, (size_t)size, "%s: function %d offset 0x%03x read 0x%08x, expected 0x%08x (bits compared 0x%08x)",
           what, fn, off, seen, predicted, care);
}

static int evaluate(const cm_read_check_t *check, uint32_t *diff_out, uint32_t *predicted_out) {
  uint32_t predicted = correct_snapshot(check->fn, check->off, check->predicted, check->lo, check->seq,
                                        cm.journal_seq);
  uint32_t uncertain = cm_cfg_uncertain(check->fn, check->off, check->lo, check->hi, check->link_mark);
  uint32_t diff = (check->seen ^ predicted) & check->care & ~uncertain;
  *diff_out = diff;
  *predicted_out = predicted;
  return diff == 0;
}

int cm_read_check(int fn, int off, uint32_t seen, uint32_t predicted, uint32_t care, cm_cycle_t lo, cm_cycle_t hi,
                  uint64_t seq, int link_mark, const char *what) {
  cm_read_check_t check;
  uint32_t diff, value;
  char text[256];

  check.fn = fn;
  check.off = off;
  check.seen = seen;
  check.predicted = predicted;
  check.care = care;
  check.lo = lo;
  check.hi = hi;
  check.seq = seq;
  check.link_mark = link_mark;
  snprintf(check.what, sizeof(check.what), "%s", what);
  if (evaluate(&check, &diff, &value)) return 0;

  if (cm_cfg_event_register(fn, off)) {
    /* an error of a TLP whose eop is still to come may explain it */
    if (cm.nreads == cm.read_size) {
      cm.read_size = cm.read_size ? 2 * cm.read_size : 64;
      cm.reads = (cm_read_check_t *)realloc(cm.reads, (size_t)cm.read_size * sizeof(cm_read_check_t));
    }
    cm.reads[cm.nreads++] = check;
    return 0;
  }
  read_text(text, sizeof(text), fn, off, seen, value, care, what);
  cm_error("%s", text);
  return 1;
}

void cm_reads_settle(int all) {
  int kept = 0;
  for (int i = 0; i < cm.nreads; i++) {
    cm_read_check_t *check = &cm.reads[i];
    uint32_t diff, value;
    if (!all && cm.now < check->hi + CM_READ_DEFER) {
      cm.reads[kept++] = *check;
      continue;
    }
    if (!evaluate(check, &diff, &value)) {
      char text[256];
      read_text(text, sizeof(text), check->fn, check->off, check->seen, value, check->care, check->what);
      cm_error("%s (settled late)", text);
    }
  }
  cm.nreads = kept;
}

/* APB */
static int apb_decode(int addr, int *fn, int *off) {
  *fn = (addr >> 12) & 7;
  *off = addr & 0xffc;
  return !((addr >> 15) & 1) && *fn < cm.nports;
}

void cm_apb_write_access(int addr, uint32_t data, uint32_t strb, cm_cycle_t cycle) {
  int fn, off;
  cm_rx_release(cycle - CM_APB_FLUX);
  if (!apb_decode(addr, &fn, &off)) return;
  cm_cfg_write(fn, off, data, strb, 1, cycle - 3, cycle, 0);
  if (fn == 0 && off >= 0x1a0 && off <= 0x1b0) cm_err_apb_write(off, data, cycle);
  if (cm_cfg_routing_offset(fn, off)) cm_versions_push(cycle - CM_APB_FLUX, cycle - 1, 0);
}

int cm_apb_read_check(int addr, uint32_t seen, cm_cycle_t cycle) {
  int fn, off;
  char what[64];

  cm_rx_release(cycle - CM_APB_FLUX);
  if (!apb_decode(addr, &fn, &off)) {
    if (seen == 0) return 0;
    cm_error("APB read of 0x%04x (no function): 0x%08x, expected 0 with pslverr", (unsigned)addr & 0xffff, seen);
    return 1;
  }
  snprintf(what, sizeof(what), "APB read at cycle %lld", cycle);
  if (cm_read_check(fn, off, seen, cm_cfg_read(fn, off), 0xffffffffu, cycle - 3, cycle, cm.journal_seq, 0, what))
    return 1;
  if (off == 0x060) {
    cm.unmodelled_reads++;
    return 2; /* Link Training is not modelled */
  }
  return 0;
}
