/* ==========================================================================
 * eyd_ref_selftest.c : directed checks of the reference model
 * ========================================================================== */

#include "eyd_ref.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

static int g_failures;
static int g_steps;
static const char *g_case = "";

/* ==========================================================================
 * Message builders
 * ========================================================================== */

static void put_bits(uint32_t *w, int lo, int width, uint64_t v) {
  for (int i = 0; i < width; i++) {
    int b = lo + i;
    w[b >> 5] &= ~(1u << (b & 31));
    w[b >> 5] |= (uint32_t)((v >> i) & 1) << (b & 31);
  }
}

typedef struct {
  uint32_t hdr[8];
  uint32_t line[16];
} msg_t;

static msg_t hdr(int opcode, int source, int tid, uint64_t addr) {
  msg_t m;
  memset(&m, 0, sizeof m);
  put_bits(m.hdr, 0, 8, (uint64_t)opcode);
  put_bits(m.hdr, 8, 4, (uint64_t)source);
  put_bits(m.hdr, 16, 8, (uint64_t)tid);
  put_bits(m.hdr, 32, 40, addr);
  return m;
}

static void fill(msg_t *m, uint8_t seed) {
  for (int k = 0; k < 64; k++) put_bits(m->line, 8 * k, 8, (uint8_t)(seed + k));
}

static int slice_of(uint64_t addr) {
  int s = 0;
  for (int k = 6; k + 1 < 40; k += 2) s ^= (int)((addr >> k) & 3);
  return s;
}

static int home_tid(uint64_t addr, int tracker) {
  return (slice_of(addr) << 6) | tracker;
}

/* ==========================================================================
 * Expectation helpers
 * ========================================================================== */

static void expect(int rc, int want_ok, const char *what) {
  g_steps++;
  if ((rc == 0) != want_ok) {
    g_failures++;
    printf("selftest %s: %s: %s (%s)\n", g_case, what, want_ok ? "rejected" : "accepted",
           want_ok ? eyd_ref_error() : "should have been refused");
  }
}

static void req(int agent, int opcode, int tid, uint64_t addr, uint8_t seed) {
  msg_t m = hdr(opcode, agent, tid, addr);
  if (opcode == EYD_OP_PUTM) fill(&m, seed);
  expect(eyd_ref_request(agent, m.hdr, m.line), 1, "request");
}

static int fwd(int agent, int opcode, uint64_t addr, int tracker) {
  msg_t m = hdr(opcode, 0, opcode == EYD_OP_PUT_ACK ? tracker : home_tid(addr, tracker), addr);
  return eyd_ref_response(EYD_PLANE_FWD_OUT, agent, m.hdr, m.line);
}

static int rsp_in(int agent, int opcode, uint64_t addr, int tracker, int dirty, uint8_t seed) {
  msg_t m = hdr(opcode, agent, home_tid(addr, tracker), addr);
  put_bits(m.hdr, 28, 1, (uint64_t)dirty);
  if (opcode == EYD_OP_DATA) fill(&m, seed);
  return eyd_ref_response(EYD_PLANE_RSP_IN, agent, m.hdr, m.line);
}

static int data_rsp(int agent, int tid, uint64_t addr, int grant, int poison, uint8_t seed) {
  msg_t m = hdr(EYD_OP_DATA_RSP, 0, tid, addr);
  put_bits(m.hdr, 29, 2, (uint64_t)grant);
  put_bits(m.hdr, 27, 1, (uint64_t)poison);
  fill(&m, seed);
  return eyd_ref_response(EYD_PLANE_RSP_OUT, agent, m.hdr, m.line);
}

static int err_rsp(int agent, int tid, uint64_t addr) {
  msg_t m = hdr(EYD_OP_ERR_RSP, 0, tid, addr);
  return eyd_ref_response(EYD_PLANE_RSP_OUT, agent, m.hdr, m.line);
}

static int mem(int event, uint64_t addr, int flag, uint8_t seed) {
  msg_t m = hdr(0, 0, 0, 0);
  fill(&m, seed);
  return eyd_ref_memory(slice_of(addr), event, addr, flag, m.line);
}

static int mem_line(int event, uint64_t addr, int flag, const uint32_t *line) {
  return eyd_ref_memory(slice_of(addr), event, addr, flag, line);
}

/* The cases evict lines of sets that they never fill. */
static void begin(const char *name) {
  g_case = name;
  eyd_ref_init(256);
  eyd_ref_config(EYD_CFG_PART_WAYS, -1, 0);
}

/* ==========================================================================
 * Cases
 * ========================================================================== */

static void case_miss_share_upgrade(void) {
  uint64_t x = 0x12340;
  begin("miss_share_upgrade");
  req(0, EYD_OP_GETS, 1, x, 0);
  expect(mem(EYD_MEM_AR, x, 0, 0), 1, "AR for GetS miss");
  expect(data_rsp(0, 1, x, 2, 0, 0x10), 0, "Data before the fill");
  expect(mem(EYD_MEM_R, x, 0, 0x10), 1, "fill");
  expect(data_rsp(0, 1, x, 1, 0, 0x10), 0, "grant S on a miss");
  expect(data_rsp(0, 1, x, 2, 0, 0x11), 0, "wrong fill data");
  expect(data_rsp(0, 1, x, 2, 0, 0x10), 1, "Data E");

  req(1, EYD_OP_GETS, 2, x, 0);
  expect(fwd(0, EYD_OP_FWD_GETS, x, 5), 1, "Fwd-GetS to the E owner");
  expect(rsp_in(0, EYD_OP_DATA, x, 5, 0, 0x10), 1, "owner data");
  expect(data_rsp(1, 2, x, 1, 0, 0x10), 1, "Data S to the second reader");

  req(2, EYD_OP_GETM, 3, x, 0);
  expect(fwd(1, EYD_OP_INV, x, 6), 1, "Inv to sharer 1");
  expect(data_rsp(2, 3, x, 3, 0, 0x10), 0, "Data M before the acks");
  expect(fwd(0, EYD_OP_INV, x, 6), 1, "Inv to sharer 0");
  expect(rsp_in(1, EYD_OP_INV_ACK, x, 6, 0, 0), 1, "ack 1");
  expect(rsp_in(1, EYD_OP_INV_ACK, x, 6, 0, 0), 0, "second ack 1");
  expect(rsp_in(0, EYD_OP_INV_ACK, x, 6, 0, 0), 1, "ack 0");
  expect(data_rsp(2, 3, x, 3, 0, 0x10), 1, "Data M");
  expect(eyd_ref_final(), 1, "final");
  expect(data_rsp(2, 3, x, 3, 0, 0x10), 0, "duplicate Data M");
}

static void case_overtaking_outputs(void) {
  uint64_t x = 0x40000;
  begin("overtaking_outputs");
  req(3, EYD_OP_GETS, 1, x, 0);
  expect(mem(EYD_MEM_AR, x, 0, 0), 1, "AR");
  expect(mem(EYD_MEM_R, x, 0, 0x20), 1, "fill");
  expect(data_rsp(3, 1, x, 2, 0, 0x20), 1, "Data E to 3");
  req(3, EYD_OP_PUTS, 2, x, 0);
  req(4, EYD_OP_GETS, 3, x, 0);
  /* the Put-Ack to 3 is still queued when 4 sees its data */
  expect(data_rsp(4, 3, x, 2, 0, 0x20), 1, "Data E to 4 behind an unseen PutS");
  expect(fwd(3, EYD_OP_PUT_ACK, x, 2), 1, "late Put-Ack");
  req(5, EYD_OP_GETS, 4, x, 0);
  expect(fwd(4, EYD_OP_FWD_GETS, x, 2), 1, "Fwd-GetS to 4");
  expect(rsp_in(4, EYD_OP_DATA, x, 2, 1, 0x30), 1, "dirty owner data");
  expect(data_rsp(5, 4, x, 1, 0, 0x30), 1, "Data S with the owner data");
  expect(eyd_ref_final(), 1, "final");
}

static void case_putm_races_fwd_getm(void) {
  uint64_t x = 0x80040;
  begin("putm_races_fwd_getm");
  req(0, EYD_OP_GETM, 1, x, 0);
  expect(mem(EYD_MEM_AR, x, 0, 0), 1, "AR");
  expect(mem(EYD_MEM_R, x, 0, 0x40), 1, "fill");
  expect(data_rsp(0, 1, x, 3, 0, 0x40), 1, "Data M to 0");
  req(1, EYD_OP_GETM, 2, x, 0);
  req(0, EYD_OP_PUTM, 3, x, 0x55);
  expect(fwd(0, EYD_OP_FWD_GETM, x, 9), 1, "Fwd-GetM to 0 ahead of its PutM");
  expect(rsp_in(0, EYD_OP_DATA, x, 9, 1, 0x55), 1, "0 answers from MI_A");
  expect(data_rsp(1, 2, x, 3, 0, 0x55), 1, "Data M to 1");
  expect(fwd(0, EYD_OP_PUT_ACK, x, 3), 1, "stale PutM acknowledged");
  expect(eyd_ref_final(), 1, "final");

  begin("putm_first");
  req(0, EYD_OP_GETM, 1, x, 0);
  expect(mem(EYD_MEM_AR, x, 0, 0), 1, "AR");
  expect(mem(EYD_MEM_R, x, 0, 0x40), 1, "fill");
  expect(data_rsp(0, 1, x, 3, 0, 0x40), 1, "Data M to 0");
  req(1, EYD_OP_GETM, 2, x, 0);
  req(0, EYD_OP_PUTM, 3, x, 0x55);
  expect(data_rsp(1, 2, x, 3, 0, 0x40), 0, "Data M with data older than the PutM");
  expect(data_rsp(1, 2, x, 3, 0, 0x55), 1, "Data M from the PutM data");
  expect(fwd(0, EYD_OP_PUT_ACK, x, 3), 1, "Put-Ack");
  expect(eyd_ref_final(), 1, "final");
}

static void case_evict_m_with_putm(void) {
  uint64_t x = 0x100080;
  begin("evict_m_with_putm_in_flight");
  req(2, EYD_OP_GETM, 7, x, 0);
  expect(mem(EYD_MEM_AR, x, 0, 0), 1, "AR");
  expect(mem(EYD_MEM_R, x, 0, 0x60), 1, "fill");
  expect(data_rsp(2, 7, x, 3, 0, 0x60), 1, "Data M");
  req(2, EYD_OP_PUTM, 8, x, 0x70);
  expect(fwd(2, EYD_OP_FWD_GETM, x, 60), 1, "victim recall");
  expect(rsp_in(2, EYD_OP_DATA, x, 60, 1, 0x70), 1, "owner data");
  msg_t w = hdr(0, 0, 0, 0);
  fill(&w, 0x60);
  expect(mem_line(EYD_MEM_W, x, 0, w.line), 0, "writeback of the old data");
  fill(&w, 0x70);
  expect(mem_line(EYD_MEM_W, x, 0, w.line), 1, "writeback of the recalled data");
  expect(mem(EYD_MEM_B, x, 0, 0), 1, "B");
  expect(fwd(2, EYD_OP_PUT_ACK, x, 8), 1, "Put-Ack for the stale PutM");
  req(3, EYD_OP_GETS, 1, x, 0);
  expect(mem(EYD_MEM_AR, x, 0, 0), 1, "miss after the eviction");
  expect(mem(EYD_MEM_R, x, 0, 0x70), 1, "fill");
  expect(data_rsp(3, 1, x, 2, 0, 0x70), 1, "Data E");
  expect(eyd_ref_final(), 1, "final");
}

static void case_silent_clean_eviction(void) {
  uint64_t x = 0x2000c0;
  begin("silent_clean_eviction");
  req(1, EYD_OP_GETS, 1, x, 0);
  expect(mem(EYD_MEM_AR, x, 0, 0), 1, "AR");
  expect(mem(EYD_MEM_R, x, 0, 0x11), 1, "fill");
  expect(data_rsp(1, 1, x, 2, 0, 0x11), 1, "Data E");
  req(1, EYD_OP_PUTS, 2, x, 0);
  expect(fwd(1, EYD_OP_PUT_ACK, x, 1), 0, "Put-Ack with the wrong tag");
  expect(fwd(1, EYD_OP_PUT_ACK, x, 2), 1, "Put-Ack");
  req(1, EYD_OP_GETS, 3, x, 0);
  expect(mem(EYD_MEM_AR, x, 0, 0), 1, "miss on a clean V line");
  expect(mem(EYD_MEM_R, x, 0, 0x11), 1, "fill");
  expect(data_rsp(1, 3, x, 2, 0, 0x11), 1, "Data E");
  expect(eyd_ref_final(), 1, "final");

  begin("dirty_line_never_silent");
  req(1, EYD_OP_GETM, 1, x, 0);
  expect(mem(EYD_MEM_AR, x, 0, 0), 1, "AR");
  expect(mem(EYD_MEM_R, x, 0, 0x11), 1, "fill");
  expect(data_rsp(1, 1, x, 3, 0, 0x11), 1, "Data M");
  req(1, EYD_OP_PUTM, 2, x, 0x22);
  expect(fwd(1, EYD_OP_PUT_ACK, x, 2), 1, "Put-Ack");
  req(1, EYD_OP_GETS, 3, x, 0);
  expect(mem(EYD_MEM_AR, x, 0, 0), 0, "miss on a dirty line without writeback");
}

static void case_dma(void) {
  uint64_t x = 0x300100;
  begin("dma_partial_write_and_read");
  msg_t m = hdr(EYD_OP_DMA_WRITE, 12, 0x21, x + 8);
  put_bits(m.hdr, 72, 13, 16);
  put_bits(m.hdr, 87, 1, 1);
  expect(eyd_ref_request(12, m.hdr, NULL), 1, "DMA write header");
  uint32_t beat[8];
  for (int k = 0; k < 8; k++) beat[k] = 0xa0a0a0a0u + (uint32_t)k;
  expect(eyd_ref_dma_beat(0, beat), 1, "DMA write beat");
  expect(mem(EYD_MEM_AR, x, 0, 0), 1, "AR for the partial write");
  expect(mem(EYD_MEM_R, x, 0, 0x00), 1, "fill");
  msg_t ack = hdr(EYD_OP_DMA_WACK, 0, 0x21, x);
  expect(eyd_ref_response(EYD_PLANE_DMA_RSP, 0, ack.hdr, NULL), 1, "write ack");

  msg_t rd = hdr(EYD_OP_DMA_READ, 13, 0x05, x);
  put_bits(rd.hdr, 72, 13, 64);
  put_bits(rd.hdr, 87, 1, 1);
  expect(eyd_ref_request(13, rd.hdr, NULL), 1, "DMA read");
  msg_t rdata = hdr(EYD_OP_DMA_RDATA, 0, 0x05, x);
  fill(&rdata, 0x00);
  for (int k = 8; k < 24; k++) put_bits(rdata.line, 8 * k, 8, (beat[k >> 2] >> (8 * (k & 3))) & 0xff);
  expect(eyd_ref_response(EYD_PLANE_DMA_RSP, 1, rdata.hdr, rdata.line), 1, "merged read data");
  expect(eyd_ref_final(), 1, "final");

  begin("dma_masked_write_to_m");
  req(0, EYD_OP_GETM, 1, x, 0);
  expect(mem(EYD_MEM_AR, x, 0, 0), 1, "AR");
  expect(mem(EYD_MEM_R, x, 0, 0x00), 1, "fill");
  expect(data_rsp(0, 1, x, 3, 0, 0x00), 1, "Data M");
  expect(eyd_ref_request(12, m.hdr, NULL), 1, "DMA write header");
  expect(eyd_ref_dma_beat(0, beat), 1, "DMA write beat");
  expect(eyd_ref_response(EYD_PLANE_DMA_RSP, 0, ack.hdr, NULL), 0, "ack before the recall");
  expect(fwd(0, EYD_OP_FWD_GETM, x, 4), 1, "recall");
  expect(rsp_in(0, EYD_OP_DATA, x, 4, 1, 0x80), 1, "owner data");
  expect(eyd_ref_response(EYD_PLANE_DMA_RSP, 0, ack.hdr, NULL), 1, "write ack");
  req(1, EYD_OP_GETS, 2, x, 0);
  msg_t want = hdr(0, 0, 0, 0);
  fill(&want, 0x80);
  for (int k = 8; k < 24; k++) put_bits(want.line, 8 * k, 8, (beat[k >> 2] >> (8 * (k & 3))) & 0xff);
  msg_t d = hdr(EYD_OP_DATA_RSP, 0, 2, x);
  put_bits(d.hdr, 29, 2, 2);
  expect(data_rsp(1, 2, x, 2, 0, 0x80), 0, "owner data over the DMA bytes");
  memcpy(d.line, want.line, sizeof d.line);
  expect(eyd_ref_response(EYD_PLANE_RSP_OUT, 1, d.hdr, d.line), 1, "DMA bytes kept");
  expect(eyd_ref_final(), 1, "final");
}

/* a full-mask DMA write miss may read memory for its victim and drop the data */
static void case_dma_full_write_miss(void) {
  uint64_t x = 0x300200;
  begin("dma_full_write_miss_read");
  msg_t m = hdr(EYD_OP_DMA_WRITE, 12, 0x22, x);
  put_bits(m.hdr, 72, 13, 64);
  expect(eyd_ref_request(12, m.hdr, NULL), 1, "DMA write header");
  uint32_t beat[8];
  for (int k = 0; k < 8; k++) beat[k] = 0xc0c0c0c0u + (uint32_t)k;
  expect(eyd_ref_dma_beat(0, beat), 1, "DMA write beat 0");
  expect(eyd_ref_dma_beat(0, beat), 1, "DMA write beat 1");
  expect(mem(EYD_MEM_AR, x, 0, 0), 1, "AR of the full write");
  expect(mem(EYD_MEM_R, x, 1, 0x55), 1, "poisoned read data, discarded");
  msg_t ack = hdr(EYD_OP_DMA_WACK, 0, 0x22, x);
  expect(eyd_ref_response(EYD_PLANE_DMA_RSP, 0, ack.hdr, NULL), 1, "write ack");
  req(3, EYD_OP_GETS, 1, x, 0);
  msg_t d = hdr(EYD_OP_DATA_RSP, 0, 1, x);
  put_bits(d.hdr, 29, 2, 2);
  for (int k = 0; k < 16; k++) d.line[k] = beat[k & 7];
  expect(eyd_ref_response(EYD_PLANE_RSP_OUT, 3, d.hdr, d.line), 1, "DMA bytes, not poisoned");
  expect(eyd_ref_final(), 1, "final");

  begin("dma_full_write_miss_no_read");
  expect(eyd_ref_request(12, m.hdr, NULL), 1, "DMA write header");
  expect(eyd_ref_dma_beat(0, beat), 1, "DMA write beat 0");
  expect(eyd_ref_dma_beat(0, beat), 1, "DMA write beat 1");
  expect(eyd_ref_response(EYD_PLANE_DMA_RSP, 0, ack.hdr, NULL), 1, "write ack without a read");
  expect(mem(EYD_MEM_AR, x, 0, 0), 0, "AR after the write completed");
  expect(eyd_ref_final(), 1, "final");
}

static void case_duplicate(void) {
  uint64_t x = 0x400140;
  begin("duplicate_request");
  req(6, EYD_OP_GETS, 1, x, 0);
  req(6, EYD_OP_GETS, 2, x, 0);
  expect(err_rsp(6, 2, x), 1, "error response to the second request");
  expect(mem(EYD_MEM_AR, x, 0, 0), 1, "AR");
  expect(mem(EYD_MEM_R, x, 0, 0x33), 1, "fill");
  expect(data_rsp(6, 1, x, 2, 0, 0x33), 1, "Data E");
  expect(eyd_ref_final(), 1, "final");

  /* the first is live until its Data is taken, even after the home sent it */
  begin("duplicate_while_data_waits");
  req(6, EYD_OP_GETS, 1, x, 0);
  expect(mem(EYD_MEM_AR, x, 0, 0), 1, "AR");
  expect(mem(EYD_MEM_R, x, 0, 0x33), 1, "fill");
  req(6, EYD_OP_GETS, 2, x, 0);
  expect(data_rsp(6, 2, x, 1, 0, 0x33), 0, "Data to the second request");
  expect(err_rsp(6, 2, x), 1, "error response to the second request");
  expect(data_rsp(6, 1, x, 2, 0, 0x33), 1, "Data E");
  req(6, EYD_OP_PUTS, 3, x, 0);
  expect(fwd(6, EYD_OP_PUT_ACK, x, 3), 1, "Put-Ack");
  req(6, EYD_OP_GETS, 4, x, 0);
  expect(err_rsp(6, 4, x), 0, "error response after the Put-Ack was taken");
  expect(data_rsp(6, 4, x, 2, 0, 0x33), 1, "Data E from V");
  expect(eyd_ref_final(), 1, "final");

  /* liveness is decided at the header handshake of the second request */
  begin("duplicate_at_header");
  req(6, EYD_OP_GETS, 1, x, 0);
  expect(mem(EYD_MEM_AR, x, 0, 0), 1, "AR");
  expect(mem(EYD_MEM_R, x, 0, 0x33), 1, "fill");
  expect(eyd_ref_config(EYD_CFG_REQ_HEADER, 6, x), 1, "header of the second request");
  expect(data_rsp(6, 1, x, 2, 0, 0x33), 1, "Data E taken before the last beat");
  msg_t put = hdr(EYD_OP_PUTM, 6, 2, x);
  fill(&put, 0x44);
  expect(eyd_ref_request(6, put.hdr, put.line), 1, "PutM whose header met the live GetS");
  expect(fwd(6, EYD_OP_PUT_ACK, x, 2), 0, "Put-Ack to the duplicate");
  expect(err_rsp(6, 2, x), 1, "error response to the duplicate PutM");
  expect(eyd_ref_final(), 1, "final");

  /* a Put is live until its Put-Ack is taken */
  begin("duplicate_putm");
  req(2, EYD_OP_GETM, 1, x, 0);
  expect(mem(EYD_MEM_AR, x, 0, 0), 1, "AR");
  expect(mem(EYD_MEM_R, x, 0, 0x10), 1, "fill");
  expect(data_rsp(2, 1, x, 3, 0, 0x10), 1, "Data M");
  req(2, EYD_OP_PUTM, 2, x, 0x20);
  req(2, EYD_OP_PUTM, 3, x, 0x30);
  expect(fwd(2, EYD_OP_PUT_ACK, x, 3), 0, "Put-Ack to the duplicate");
  expect(err_rsp(2, 3, x), 1, "error response to the duplicate PutM");
  expect(fwd(2, EYD_OP_PUT_ACK, x, 2), 1, "Put-Ack");
  req(2, EYD_OP_GETS, 4, x, 0);
  expect(data_rsp(2, 4, x, 2, 0, 0x30), 0, "data of the duplicate PutM");
  expect(data_rsp(2, 4, x, 2, 0, 0x20), 1, "data of the first PutM");
  expect(eyd_ref_final(), 1, "final");

  /* a duplicate is never live, so its pending error response binds nothing */
  begin("request_after_duplicate");
  req(6, EYD_OP_GETS, 1, x, 0);
  req(6, EYD_OP_GETS, 2, x, 0);
  expect(mem(EYD_MEM_AR, x, 0, 0), 1, "AR");
  expect(mem(EYD_MEM_R, x, 0, 0x33), 1, "fill");
  expect(data_rsp(6, 1, x, 2, 0, 0x33), 1, "Data E");
  req(6, EYD_OP_PUTS, 3, x, 0);
  expect(err_rsp(6, 3, x), 0, "error response to a PutS behind a duplicate");
  expect(fwd(6, EYD_OP_PUT_ACK, x, 3), 1, "Put-Ack");
  expect(err_rsp(6, 2, x), 1, "error response to the duplicate");
  expect(eyd_ref_final(), 1, "final");

  /* an error response other than ERR_DUPLICATE keeps its request live */
  begin("duplicate_while_error_waits");
  req(6, EYD_OP_GETS, 1, x, 0);
  expect(mem(EYD_MEM_AR, x, 0, 0), 1, "AR");
  expect(mem(EYD_MEM_R, x, 0, 0x33), 1, "fill");
  expect(data_rsp(6, 1, x, 2, 0, 0x33), 1, "Data E");
  req(6, EYD_OP_GETS, 2, x, 0);
  req(6, EYD_OP_PUTS, 3, x, 0);
  expect(fwd(6, EYD_OP_PUT_ACK, x, 3), 0, "Put-Ack to the duplicate PutS");
  expect(err_rsp(6, 3, x), 1, "error response to the duplicate PutS");
  expect(err_rsp(6, 2, x), 1, "error response to the GetS of the owner");
  req(6, EYD_OP_PUTS, 4, x, 0);
  expect(fwd(6, EYD_OP_PUT_ACK, x, 4), 1, "Put-Ack");
  expect(eyd_ref_final(), 1, "final");
}

static void case_write_error(void) {
  uint64_t x = 0x500180;
  begin("writeback_slverr");
  req(0, EYD_OP_GETM, 1, x, 0);
  expect(mem(EYD_MEM_AR, x, 0, 0), 1, "AR");
  expect(mem(EYD_MEM_R, x, 0, 0x01), 1, "fill");
  expect(data_rsp(0, 1, x, 3, 0, 0x01), 1, "Data M");
  req(0, EYD_OP_PUTM, 2, x, 0x44);
  expect(fwd(0, EYD_OP_PUT_ACK, x, 2), 1, "Put-Ack");
  msg_t w = hdr(0, 0, 0, 0);
  fill(&w, 0x44);
  expect(mem_line(EYD_MEM_W, x, 0, w.line), 1, "victim writeback");
  expect(mem(EYD_MEM_B, x, 2, 0), 1, "SLVERR");
  expect(eyd_ref_final(), 0, "final without the repeated write");
  expect(mem_line(EYD_MEM_W, x, 1, w.line), 1, "repeated write with poison");
  expect(mem(EYD_MEM_B, x, 0, 0), 1, "OKAY");
  expect(eyd_ref_final(), 1, "final");
}

static void case_owner_errors(void) {
  uint64_t x = 0x600200;
  begin("owner_requests_and_clean_answers");
  req(0, EYD_OP_GETM, 1, x, 0);
  expect(mem(EYD_MEM_AR, x, 0, 0), 1, "AR");
  expect(mem(EYD_MEM_R, x, 0, 0x05), 1, "fill");
  expect(data_rsp(0, 1, x, 3, 0, 0x05), 1, "Data M");
  req(0, EYD_OP_GETS, 2, x, 0);
  expect(fwd(0, EYD_OP_FWD_GETS, x, 1), 0, "forward to the requester itself");
  expect(err_rsp(0, 2, x), 1, "GetS from the owner answered with an error");
  req(0, EYD_OP_PUTS, 3, x, 0);
  expect(fwd(0, EYD_OP_PUT_ACK, x, 3), 0, "Put-Ack for PutS of an M owner");
  expect(err_rsp(0, 3, x), 1, "PutS of an M owner answered with an error");
  req(1, EYD_OP_GETS, 4, x, 0);
  expect(fwd(0, EYD_OP_FWD_GETS, x, 7), 1, "Fwd-GetS");
  expect(rsp_in(0, EYD_OP_INV_ACK, x, 7, 0, 0), 1, "owner gives its clean copy up");
  expect(data_rsp(1, 4, x, 1, 0, 0x05), 1, "Data S from the LLC");
  req(2, EYD_OP_GETM, 5, x, 0);
  expect(fwd(0, EYD_OP_INV, x, 8), 0, "Inv to the owner that gave up");
  expect(fwd(1, EYD_OP_INV, x, 8), 1, "Inv to the only sharer");
  expect(rsp_in(1, EYD_OP_INV_ACK, x, 8, 0, 0), 1, "ack");
  expect(data_rsp(2, 5, x, 3, 0, 0x05), 1, "Data M");
  expect(eyd_ref_final(), 1, "final");
}

static void case_s_eviction(void) {
  uint64_t x = 0x700240;
  begin("dirty_s_eviction_writes_after_acks");
  req(0, EYD_OP_GETM, 1, x, 0);
  expect(mem(EYD_MEM_AR, x, 0, 0), 1, "AR");
  expect(mem(EYD_MEM_R, x, 0, 0x05), 1, "fill");
  expect(data_rsp(0, 1, x, 3, 0, 0x05), 1, "Data M");
  req(1, EYD_OP_GETS, 2, x, 0);
  expect(fwd(0, EYD_OP_FWD_GETS, x, 7), 1, "Fwd-GetS");
  expect(rsp_in(0, EYD_OP_DATA, x, 7, 1, 0x09), 1, "dirty owner data");
  expect(data_rsp(1, 2, x, 1, 0, 0x09), 1, "Data S");
  expect(fwd(1, EYD_OP_INV, x, 9), 1, "victim Inv to sharer 1");
  msg_t w = hdr(0, 0, 0, 0);
  fill(&w, 0x09);
  expect(mem_line(EYD_MEM_W, x, 0, w.line), 0, "writeback before the acks");
  expect(fwd(0, EYD_OP_INV, x, 9), 1, "victim Inv to sharer 0");
  expect(rsp_in(0, EYD_OP_INV_ACK, x, 9, 0, 0), 1, "ack 0");
  expect(rsp_in(1, EYD_OP_INV_ACK, x, 9, 0, 0), 1, "ack 1");
  expect(mem_line(EYD_MEM_W, x, 0, w.line), 1, "writeback");
  expect(mem(EYD_MEM_B, x, 0, 0), 1, "B");
  expect(eyd_ref_final(), 1, "final");
}

/* agent 2 owns x in M, then is fenced */
static void fenced_owner(uint64_t x) {
  req(2, EYD_OP_GETM, 1, x, 0);
  expect(mem(EYD_MEM_AR, x, 0, 0), 1, "AR");
  expect(mem(EYD_MEM_R, x, 0, 0x70), 1, "fill");
  expect(data_rsp(2, 1, x, 3, 0, 0x70), 1, "Data M to 2");
}

static void expect_dir(uint64_t x, int state, int owner, int sharers, const char *what) {
  int st, ow, sh, d, p;
  int split = eyd_ref_dir(x, &st, &ow, &sh, &d, &p);
  int ok = !split && st == state && sh == sharers && d && p &&
           (owner < 0 || ow == owner);
  expect(ok ? 0 : 1, 1, what);
}

static void case_fenced_owner(void) {
  uint64_t x = 0x900300;
  begin("gets_after_settled_fence_granted_e");
  fenced_owner(x);
  expect(eyd_ref_config(EYD_CFG_FENCE, 0, 1u << 2), 1, "fence of 2");
  expect(eyd_ref_config(EYD_CFG_FENCE_SETTLED, 0, 1u << 2), 1, "fence in force");
  req(0, EYD_OP_GETS, 2, x, 0);
  expect(data_rsp(0, 2, x, 1, 1, 0), 0, "Data S for a GetS ordered behind the fence");
  expect(data_rsp(0, 2, x, 2, 0, 0), 0, "clean Data E after the lost copy");
  expect(data_rsp(0, 2, x, 2, 1, 0), 1, "poisoned Data E");
  expect_dir(x, EYD_DIR_E, 0, 0, "E owned by 0, dirty and poisoned");
  expect(eyd_ref_final(), 1, "final");

  begin("gets_waiting_at_fence_granted_s");
  fenced_owner(x);
  req(0, EYD_OP_GETS, 2, x, 0);
  expect(eyd_ref_config(EYD_CFG_FENCE, 0, 1u << 2), 1, "fence of 2");
  expect(eyd_ref_config(EYD_CFG_FENCE_SETTLED, 0, 1u << 2), 1, "fence in force");
  expect(data_rsp(0, 2, x, 1, 1, 0), 1, "poisoned Data S, ordered ahead of the fence");
  expect_dir(x, EYD_DIR_S, -1, 1 << 0, "S shared by 0");
  req(1, EYD_OP_GETM, 3, x, 0);
  expect(fwd(0, EYD_OP_FWD_GETM, x, 4), 0, "Fwd-GetM to a sharer");
  expect(fwd(0, EYD_OP_INV, x, 4), 1, "Inv to sharer 0");
  expect(rsp_in(0, EYD_OP_INV_ACK, x, 4, 0, 0), 1, "ack 0");
  expect(data_rsp(1, 3, x, 3, 1, 0), 1, "poisoned Data M");
  expect(eyd_ref_final(), 1, "final");

  begin("gets_waiting_at_fence_granted_e");
  fenced_owner(x);
  req(0, EYD_OP_GETS, 2, x, 0);
  expect(eyd_ref_config(EYD_CFG_FENCE, 0, 1u << 2), 1, "fence of 2");
  expect(data_rsp(0, 2, x, 2, 1, 0), 1, "poisoned Data E, ordered behind the fence");
  expect_dir(x, EYD_DIR_E, 0, 0, "E owned by 0");
  req(1, EYD_OP_GETM, 3, x, 0);
  expect(fwd(0, EYD_OP_INV, x, 4), 0, "Inv to the new owner");
  expect(fwd(0, EYD_OP_FWD_GETM, x, 4), 1, "Fwd-GetM to owner 0");
  expect(rsp_in(0, EYD_OP_DATA, x, 4, 1, 0x71), 1, "owner data");
  expect(data_rsp(1, 3, x, 3, 0, 0x71), 1, "Data M with the owner data");
  expect(eyd_ref_final(), 1, "final");

  begin("gets_before_fence_in_force");
  fenced_owner(x);
  expect(eyd_ref_config(EYD_CFG_FENCE, 0, 1u << 2), 1, "fence of 2");
  req(0, EYD_OP_GETS, 2, x, 0);
  expect(eyd_ref_config(EYD_CFG_FENCE_SETTLED, 0, 1u << 2), 1, "fence in force");
  req(1, EYD_OP_GETS, 3, x, 0);
  expect(data_rsp(0, 2, x, 1, 1, 0), 1, "poisoned Data S while the fence may be on its way");
  expect(data_rsp(1, 3, x, 1, 1, 0), 1, "poisoned Data S to the second reader");
  expect_dir(x, EYD_DIR_S, -1, 3, "S shared by 0 and 1");
  expect(eyd_ref_final(), 1, "final");

  for (int settled = 0; settled < 2; settled++) {
    begin(settled ? "puts_after_sharer_fence_leaves_v" : "puts_around_sharer_fence_may_leave_s");
    req(1, EYD_OP_GETS, 1, x, 0);
    expect(mem(EYD_MEM_AR, x, 0, 0), 1, "AR");
    expect(mem(EYD_MEM_R, x, 0, 0x72), 1, "fill");
    expect(data_rsp(1, 1, x, 2, 0, 0x72), 1, "Data E to 1");
    req(2, EYD_OP_GETS, 2, x, 0);
    expect(fwd(1, EYD_OP_FWD_GETS, x, 3), 1, "Fwd-GetS to 1");
    expect(rsp_in(1, EYD_OP_DATA, x, 3, 0, 0x72), 1, "clean owner data");
    expect(data_rsp(2, 2, x, 1, 0, 0x72), 1, "Data S to 2");
    if (settled) {
      expect(eyd_ref_config(EYD_CFG_FENCE, 0, 1u << 2), 1, "fence of sharer 2");
      expect(eyd_ref_config(EYD_CFG_FENCE_SETTLED, 0, 1u << 2), 1, "fence in force");
      req(1, EYD_OP_PUTS, 4, x, 0);
    } else {
      req(1, EYD_OP_PUTS, 4, x, 0);
      expect(eyd_ref_config(EYD_CFG_FENCE, 0, 1u << 2), 1, "fence of sharer 2");
    }
    expect(fwd(1, EYD_OP_PUT_ACK, x, 4), 1, "Put-Ack");
    req(3, EYD_OP_GETS, 5, x, 0);
    expect(data_rsp(3, 5, x, 1, 0, 0x72), !settled, "Data S, the line kept in S");
    if (!settled) expect(eyd_ref_final(), 1, "final");
    if (settled) {
      expect(data_rsp(3, 5, x, 2, 0, 0x72), 1, "Data E, the line left in V");
      expect(eyd_ref_final(), 1, "final");
    }
  }

  begin("fenced_requester_answered_once");
  req(3, EYD_OP_GETS, 9, x, 0);
  expect(eyd_ref_config(EYD_CFG_FENCE, 0, 1u << 3), 1, "fence of the requester");
  expect(err_rsp(3, 9, x), 1, "error response");
  expect(err_rsp(3, 9, x), 0, "second error response");
  expect(data_rsp(3, 9, x, 2, 0, 0), 0, "Data after the error response");
}

/* Owner 2 answers the Fwd-GetS of a GetS of agent 0 around its fence. An
 * answer taken in the window before the fence is in force may be used or
 * dropped, one taken earlier is used and one taken after it is dropped. */
static void answer_around_fence(int window, int after) {
  uint64_t x = 0x900340;
  fenced_owner(x);
  req(0, EYD_OP_GETS, 2, x, 0);
  expect(fwd(2, EYD_OP_FWD_GETS, x, 4), 1, "Fwd-GetS to owner 2");
  if (window) expect(eyd_ref_config(EYD_CFG_FENCE_WINDOW, 0, 1u << 2), 1, "window of 2");
  if (after) expect(eyd_ref_config(EYD_CFG_FENCE, 0, 1u << 2), 1, "fence of 2");
  expect(rsp_in(2, EYD_OP_DATA, x, 4, 1, 0x72), 1, "owner data");
  if (!after) expect(eyd_ref_config(EYD_CFG_FENCE, 0, 1u << 2), 1, "fence of 2");
}

static void case_answer_window(void) {
  uint64_t x = 0x900340;
  begin("answer_before_window_used");
  answer_around_fence(0, 0);
  expect(data_rsp(0, 2, x, 1, 1, 0), 0, "poisoned Data S after the owner data was used");
  expect(data_rsp(0, 2, x, 1, 0, 0x72), 1, "Data S with the owner data");
  expect(eyd_ref_final(), 1, "final");

  begin("answer_in_window_used");
  answer_around_fence(1, 0);
  expect(data_rsp(0, 2, x, 1, 0, 0x72), 1, "Data S with the owner data");
  expect(eyd_ref_final(), 1, "final");

  begin("answer_in_window_dropped");
  answer_around_fence(1, 0);
  expect(data_rsp(0, 2, x, 1, 0, 0x70), 0, "clean Data S with the LLC copy");
  expect(data_rsp(0, 2, x, 1, 1, 0), 1, "poisoned Data S from the LLC copy");
  expect_dir(x, EYD_DIR_S, -1, 1 << 0, "S shared by 0, dirty and poisoned");
  expect(eyd_ref_final(), 1, "final");

  begin("answer_after_fence_dropped");
  answer_around_fence(1, 1);
  expect(data_rsp(0, 2, x, 1, 0, 0x72), 0, "Data S with the data of a fenced owner");
  expect(data_rsp(0, 2, x, 1, 1, 0), 1, "poisoned Data S from the LLC copy");
  expect(eyd_ref_final(), 1, "final");
}

/* The egress of a released agent discards what it was still owed, and
 * nothing may reach it afterwards. */
static void case_release_discards(void) {
  uint64_t x = 0x900380;
  begin("release_discards_owed_responses");
  expect(eyd_ref_config(EYD_CFG_FENCE, 0, 1u << 3), 1, "fence of 3");
  req(3, EYD_OP_GETS, 7, x, 0);
  expect(eyd_ref_config(EYD_CFG_FENCE, 0, 0), 1, "release of 3");
  expect(err_rsp(3, 7, x), 0, "error response after the release");
  expect(eyd_ref_final(), 1, "final");
}

/* A fenced agent that keeps taking response beats gets every response owed
 * to it, and only its egress discard or its release excuses one. */
static void case_fenced_response_owed(void) {
  uint64_t x = 0x900380;
  begin("fenced_agent_owed_error_response");
  expect(eyd_ref_config(EYD_CFG_FENCE, 0, 1u << 3), 1, "fence of 3");
  req(3, EYD_OP_GETS, 7, x, 0);
  expect(eyd_ref_final(), 0, "final without the error response");

  begin("fenced_agent_response_discarded_after_drain_limit");
  expect(eyd_ref_config(EYD_CFG_FENCE, 0, 1u << 3), 1, "fence of 3");
  req(3, EYD_OP_GETS, 7, x, 0);
  expect(eyd_ref_config(EYD_CFG_RSP_LOSSY, 0, 1u << 3), 1, "drain limit of 3 reached");
  expect(eyd_ref_final(), 1, "final");

  begin("fenced_request_in_flight_owes_one_response");
  req(1, EYD_OP_GETM, 1, x, 0);
  expect(mem(EYD_MEM_AR, x, 0, 0), 1, "AR");
  req(3, EYD_OP_GETS, 2, x, 0);
  expect(eyd_ref_config(EYD_CFG_FENCE, 0, 1u << 3), 1, "fence of 3, its GetS queued");
  expect(mem(EYD_MEM_R, x, 0, 0x79), 1, "fill");
  expect(data_rsp(1, 1, x, 3, 0, 0x79), 1, "Data M to 1");
  expect(eyd_ref_final(), 0, "final without a response to the GetS of 3");
  expect(err_rsp(3, 2, x), 1, "error response to 3");
  expect(eyd_ref_final(), 1, "final");
}

/* requesters fenced while their trackers wait for a fill or for answers */
static void case_fenced_requester(void) {
  uint64_t x = 0x900340;
  int st, ow, sh, d, p;

  begin("gets_behind_fenced_miss_granted_clean_e");
  req(2, EYD_OP_GETM, 1, x, 0);
  expect(mem(EYD_MEM_AR, x, 0, 0), 1, "AR");
  req(0, EYD_OP_GETS, 2, x, 0);
  expect(eyd_ref_config(EYD_CFG_FENCE, 0, 1u << 2), 1, "fence of the requester");
  expect(eyd_ref_config(EYD_CFG_FENCE_SETTLED, 0, 1u << 2), 1, "fence in force");
  expect(mem(EYD_MEM_R, x, 0, 0x74), 1, "fill");
  expect(data_rsp(2, 1, x, 3, 0, 0x74), 0, "Data M to the fenced requester");
  expect(err_rsp(2, 1, x), 1, "error response to the fenced requester");
  expect(eyd_ref_dir(x, &st, &ow, &sh, &d, &p) || st != EYD_DIR_V || d || p, 1,
         "V with the memory data after the fenced miss");
  expect(data_rsp(0, 2, x, 1, 1, 0x74), 0, "poisoned Data S, as if ordered ahead of the fence");
  expect(data_rsp(0, 2, x, 2, 1, 0x74), 0, "poisoned Data E, as after a lost copy");
  expect(data_rsp(0, 2, x, 2, 0, 0x74), 1, "clean Data E with the memory data");
  expect(eyd_ref_dir(x, &st, &ow, &sh, &d, &p) || st != EYD_DIR_E || ow != 0 || d || p, 1,
         "E owned by 0, clean");
  expect(eyd_ref_final(), 1, "final");

  begin("fenced_miss_fill_before_fence_in_force_unchecked");
  req(2, EYD_OP_GETM, 1, x, 0);
  expect(mem(EYD_MEM_AR, x, 0, 0), 1, "AR");
  req(0, EYD_OP_GETS, 2, x, 0);
  expect(eyd_ref_config(EYD_CFG_FENCE, 0, 1u << 2), 1, "fence of the requester");
  expect(mem(EYD_MEM_R, x, 0, 0x75), 1, "fill");
  expect(data_rsp(2, 1, x, 3, 0, 0x75), 1, "Data M delivered to the fenced requester");
  expect(data_rsp(0, 2, x, 1, 1, 0x75), 1, "poisoned Data S from the fence");
  expect(data_rsp(0, 2, x, 1, 1, 0x75), 0, "second response to one request");

  begin("fenced_requester_of_fwd_gets_left_out");
  req(1, EYD_OP_GETM, 1, x, 0);
  expect(mem(EYD_MEM_AR, x, 0, 0), 1, "AR");
  expect(mem(EYD_MEM_R, x, 0, 0x76), 1, "fill");
  expect(data_rsp(1, 1, x, 3, 0, 0x76), 1, "Data M to 1");
  req(3, EYD_OP_GETS, 2, x, 0);
  expect(fwd(1, EYD_OP_FWD_GETS, x, 5), 1, "Fwd-GetS to owner 1");
  expect(eyd_ref_config(EYD_CFG_FENCE, 0, 1u << 3), 1, "fence of the requester");
  expect(eyd_ref_config(EYD_CFG_FENCE_SETTLED, 0, 1u << 3), 1, "fence in force");
  expect(rsp_in(1, EYD_OP_DATA, x, 5, 1, 0x77), 1, "dirty owner data");
  expect(data_rsp(3, 2, x, 1, 0, 0x77), 0, "Data S to the fenced requester");
  expect(err_rsp(3, 2, x), 1, "error response to the fenced requester");
  expect(eyd_ref_dir(x, &st, &ow, &sh, &d, &p) || st != EYD_DIR_S || sh != 1 << 1 || !d || p, 1,
         "S shared by the old owner alone, dirty");
  expect(eyd_ref_final(), 1, "final");

  begin("fenced_requester_of_fwd_gets_owner_ack_leaves_v");
  req(1, EYD_OP_GETS, 1, x, 0);
  expect(mem(EYD_MEM_AR, x, 0, 0), 1, "AR");
  expect(mem(EYD_MEM_R, x, 0, 0x78), 1, "fill");
  expect(data_rsp(1, 1, x, 2, 0, 0x78), 1, "Data E to 1");
  req(3, EYD_OP_GETS, 2, x, 0);
  expect(fwd(1, EYD_OP_FWD_GETS, x, 5), 1, "Fwd-GetS to owner 1");
  expect(eyd_ref_config(EYD_CFG_FENCE, 0, 1u << 3), 1, "fence of the requester");
  expect(eyd_ref_config(EYD_CFG_FENCE_SETTLED, 0, 1u << 3), 1, "fence in force");
  expect(rsp_in(1, EYD_OP_INV_ACK, x, 5, 0, 0), 1, "clean owner gives up");
  expect(data_rsp(3, 2, x, 1, 0, 0x78), 0, "Data S to the fenced requester");
  expect(err_rsp(3, 2, x), 1, "error response to the fenced requester");
  expect(eyd_ref_dir(x, &st, &ow, &sh, &d, &p) || st != EYD_DIR_V || d || p, 1, "V, clean");
  req(0, EYD_OP_GETS, 3, x, 0);
  expect(data_rsp(0, 3, x, 1, 0, 0x78), 0, "Data S from V");
  expect(data_rsp(0, 3, x, 2, 0, 0x78), 1, "Data E from V");
  expect(eyd_ref_final(), 1, "final");
}

/* a coherent full-line DMA write to a line whose owner is fenced sends nothing */
static void case_fenced_owner_dma(void) {
  uint64_t x = 0x900400;
  begin("fenced_owner_full_dma_write");
  fenced_owner(x);
  expect(eyd_ref_config(EYD_CFG_FENCE, 0, 1u << 2), 1, "fence of 2");
  expect(eyd_ref_config(EYD_CFG_FENCE_SETTLED, 0, 1u << 2), 1, "fence in force");
  msg_t m = hdr(EYD_OP_DMA_WRITE, 12, 0x31, x);
  put_bits(m.hdr, 72, 13, 64);
  put_bits(m.hdr, 87, 1, 1);
  expect(eyd_ref_request(12, m.hdr, NULL), 1, "DMA write header");
  uint32_t beat[8];
  for (int k = 0; k < 8; k++) beat[k] = 0xd0d0d0d0u + (uint32_t)k;
  expect(eyd_ref_dma_beat(0, beat), 1, "DMA write beat 0");
  expect(eyd_ref_dma_beat(0, beat), 1, "DMA write beat 1");
  req(3, EYD_OP_GETS, 1, x, 0);
  msg_t d = hdr(EYD_OP_DATA_RSP, 0, 1, x);
  put_bits(d.hdr, 29, 2, 2);
  for (int k = 0; k < 16; k++) d.line[k] = beat[k & 7];
  expect(eyd_ref_response(EYD_PLANE_RSP_OUT, 3, d.hdr, d.line), 1,
         "clean Data(E) with the DMA bytes before the write ack");
  msg_t ack = hdr(EYD_OP_DMA_WACK, 0, 0x31, x);
  expect(eyd_ref_response(EYD_PLANE_DMA_RSP, 0, ack.hdr, NULL), 1, "write ack");
  expect(eyd_ref_final(), 1, "final");
}

/* Five DMA reads and a DMA write of other streams may all be served unseen
 * ahead of a GetM, in 275 orders. Orders that have served the GetM already
 * cannot explain its Data and must not count toward the closure limit. */
static void case_unseen_dma_before_getm(void) {
  uint64_t x = 0xa00300;
  begin("unseen_dma_lines_before_getm");
  req(0, EYD_OP_GETS, 1, x, 0);
  expect(mem(EYD_MEM_AR, x, 0, 0), 1, "AR");
  expect(mem(EYD_MEM_R, x, 0, 0x40), 1, "fill");
  expect(data_rsp(0, 1, x, 2, 0, 0x40), 1, "Data E");
  req(0, EYD_OP_PUTS, 2, x, 0);
  expect(fwd(0, EYD_OP_PUT_ACK, x, 2), 1, "Put-Ack, line in V");

  msg_t w = hdr(EYD_OP_DMA_WRITE, 12, 0x30, x);
  put_bits(w.hdr, 72, 13, 16);
  put_bits(w.hdr, 87, 1, 1);
  expect(eyd_ref_request(12, w.hdr, NULL), 1, "DMA write header");
  uint32_t beat[8];
  for (int k = 0; k < 8; k++) beat[k] = 0xe0e0e0e0u + (uint32_t)k;
  expect(eyd_ref_dma_beat(0, beat), 1, "DMA write beat");
  static const int port[5] = {1, 1, 2, 2, 3};
  static const int stream[5] = {0, 1, 0, 1, 0};
  for (int i = 0; i < 5; i++) {
    msg_t rd = hdr(EYD_OP_DMA_READ, 12 + port[i], 0x40 + i, x);
    put_bits(rd.hdr, 72, 13, 64);
    put_bits(rd.hdr, 85, 2, (uint64_t)stream[i]);
    put_bits(rd.hdr, 87, 1, 1);
    expect(eyd_ref_request(12 + port[i], rd.hdr, NULL), 1, "DMA read header");
  }
  req(1, EYD_OP_GETM, 1, x, 0);

  msg_t d = hdr(EYD_OP_DATA_RSP, 0, 1, x);
  put_bits(d.hdr, 29, 2, 3);
  fill(&d, 0x41);
  expect(eyd_ref_response(EYD_PLANE_RSP_OUT, 1, d.hdr, d.line), 0, "Data M of no order");
  fill(&d, 0x40);
  for (int k = 0; k < 4; k++) d.line[k] = beat[k];
  expect(eyd_ref_response(EYD_PLANE_RSP_OUT, 1, d.hdr, d.line), 1,
         "Data M with the DMA bytes, every read and the write served unseen");
  for (int i = 0; i < 5; i++) {
    msg_t rdata = hdr(EYD_OP_DMA_RDATA, 0, 0x40 + i, x);
    fill(&rdata, 0x40);
    expect(eyd_ref_response(EYD_PLANE_DMA_RSP, port[i], rdata.hdr, rdata.line), 1,
           "read data served ahead of the write");
  }
  msg_t ack = hdr(EYD_OP_DMA_WACK, 0, 0x30, x);
  expect(eyd_ref_response(EYD_PLANE_DMA_RSP, 0, ack.hdr, NULL), 1, "write ack");
  expect(eyd_ref_final(), 1, "final");
}

/* one DMA line operation, its write bytes kept in image */
static void dma_line_op(int port, int stream, int tid, int write, uint64_t addr, int len,
                        uint8_t seed, uint8_t *image) {
  msg_t m = hdr(write ? EYD_OP_DMA_WRITE : EYD_OP_DMA_READ, 12 + port, tid, addr);
  put_bits(m.hdr, 72, 13, (uint64_t)len);
  put_bits(m.hdr, 85, 2, (uint64_t)stream);
  expect(eyd_ref_request(12 + port, m.hdr, NULL), 1, write ? "DMA write header" : "DMA read header");
  if (!write) return;
  for (int b = 0; b < (len + 31) / 32; b++) {
    uint32_t beat[8];
    for (int k = 0; k < 8; k++) beat[k] = 0x01010101u * (uint32_t)(seed + 8 * b + k);
    expect(eyd_ref_dma_beat(port, beat), 1, "DMA write beat");
    for (int k = 0; k < 32 && 32 * b + k < len; k++)
      image[32 * b + k] = (uint8_t)(beat[k >> 2] >> (8 * (k & 3)));
  }
}

/* Four LLC-coherent DMA writes and three reads of other streams may be served
 * unseen ahead of the write whose ack comes first, in about 1,000 closure
 * states. The lines are then taken in header order. */
static void case_write_ack_many_orders(void) {
  uint64_t x = 0xa00900;
  static const int port[7] = {0, 3, 2, 1, 2, 3, 1};
  static const int stream[7] = {0, 1, 0, 2, 2, 1, 3};
  static const int write[7] = {1, 1, 1, 1, 0, 0, 0};
  static const int len[7] = {64, 63, 4, 12, 64, 64, 22};
  uint8_t image[64];
  begin("write_ack_after_many_unseen_dma_lines");
  req(0, EYD_OP_GETS, 1, x, 0);
  expect(mem(EYD_MEM_AR, x, 0, 0), 1, "AR");
  expect(mem(EYD_MEM_R, x, 0, 0x40), 1, "fill");
  expect(data_rsp(0, 1, x, 2, 0, 0x40), 1, "Data E");
  req(0, EYD_OP_PUTS, 2, x, 0);
  expect(fwd(0, EYD_OP_PUT_ACK, x, 2), 1, "Put-Ack, line in V");
  for (int k = 0; k < 64; k++) image[k] = (uint8_t)(0x40 + k);
  for (int i = 0; i < 7; i++)
    dma_line_op(port[i], stream[i], 0x50 + i, write[i], x, len[i], (uint8_t)(0x10 * i), image);

  for (int i = 0; i < 4; i++) {
    msg_t ack = hdr(EYD_OP_DMA_WACK, 0, 0x50 + i, x);
    expect(eyd_ref_response(EYD_PLANE_DMA_RSP, port[i], ack.hdr, NULL), 1, "write ack");
  }
  msg_t stray = hdr(EYD_OP_DMA_RDATA, 0, 0x54, x);
  fill(&stray, 0x99);
  expect(eyd_ref_response(EYD_PLANE_DMA_RSP, 2, stray.hdr, stray.line), 0, "read data of no order");
  for (int i = 4; i < 7; i++) {
    msg_t rdata = hdr(EYD_OP_DMA_RDATA, 0, 0x50 + i, x);
    for (int k = 0; k < 64; k++) put_bits(rdata.line, 8 * k, 8, image[k]);
    expect(eyd_ref_response(EYD_PLANE_DMA_RSP, port[i], rdata.hdr, rdata.line), 1,
           "read data after every write");
  }
  expect(eyd_ref_final(), 1, "final");
}

/* a victim comes only from a set whose ways can all be taken */
static void case_victim_needs_full_set(void) {
  uint64_t x = 0x500280;
  g_case = "victim_in_set_with_free_ways";
  eyd_ref_init(256);
  req(1, EYD_OP_GETM, 1, x, 0);
  expect(mem(EYD_MEM_AR, x, 0, 0), 1, "AR");
  expect(mem(EYD_MEM_R, x, 0, 0x20), 1, "fill");
  expect(data_rsp(1, 1, x, 3, 0, 0x20), 1, "Data M");
  expect(fwd(1, EYD_OP_FWD_GETM, x, 6), 0, "recall of the only line of its set");

  g_case = "victim_in_one_way_partition";
  eyd_ref_init(256);
  expect(eyd_ref_config(EYD_CFG_PART_WAYS, 1, 0x0001), 1, "one way for partition 1");
  req(1, EYD_OP_GETM, 1, x, 0);
  expect(mem(EYD_MEM_AR, x, 0, 0), 1, "AR");
  expect(mem(EYD_MEM_R, x, 0, 0x20), 1, "fill");
  expect(data_rsp(1, 1, x, 3, 0, 0x20), 1, "Data M");
  req(2, EYD_OP_GETS, 1, x + 0x14000, 0);
  expect(fwd(1, EYD_OP_FWD_GETM, x, 6), 1, "recall for a miss in the same set");
}

int main(void) {
  case_owner_errors();
  case_s_eviction();
  case_miss_share_upgrade();
  case_overtaking_outputs();
  case_putm_races_fwd_getm();
  case_evict_m_with_putm();
  case_silent_clean_eviction();
  case_dma();
  case_dma_full_write_miss();
  case_duplicate();
  case_write_error();
  case_fenced_owner();
  case_answer_window();
  case_release_discards();
  case_fenced_response_owed();
  case_fenced_requester();
  case_fenced_owner_dma();
  case_victim_needs_full_set();
  case_unseen_dma_before_getm();
  case_write_ack_many_orders();
  if (g_failures) {
    printf("TEST FAILED ref_model_selftest: %d of %d steps\n", g_failures, g_steps);
    return 1;
  }
  printf("TEST PASSED ref_model_selftest\n");
  return 0;
}
