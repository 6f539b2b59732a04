/* ==========================================================================
 * eyd_ref.h : reference model of the Eurydome-LLC home
 * ========================================================================== */

#ifndef EYD_REF_H
#define EYD_REF_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* ==========================================================================
 * Constants shared with the testbench
 * ========================================================================== */

#define EYD_NUM_AGENTS   12
#define EYD_NUM_DMA      4
#define EYD_NUM_SLICES   4
#define EYD_LINE_BYTES   64

/* planes seen by eyd_ref_response */
enum eyd_plane {
  EYD_PLANE_RSP_IN  = 0,
  EYD_PLANE_FWD_OUT = 1,
  EYD_PLANE_RSP_OUT = 2,
  EYD_PLANE_DMA_RSP = 3
};

/* memory events seen by eyd_ref_memory */
enum eyd_mem_event {
  EYD_MEM_AR = 0,
  EYD_MEM_R  = 1,
  EYD_MEM_W  = 2,
  EYD_MEM_B  = 3
};

/* configuration items for eyd_ref_config */
enum eyd_cfg_item {
  EYD_CFG_SRC_PARTS     = 0,
  EYD_CFG_FENCE         = 1,
  EYD_CFG_ROGUE         = 2,
  EYD_CFG_ACK_TID       = 3,
  EYD_CFG_POISON        = 4,  /* value: line address whose data was made uncorrectable */
  EYD_CFG_TAG_LOST      = 5,  /* value: line address whose directory entry was made unreadable */
  EYD_CFG_LOSS_CLEAR    = 6,  /* index: slice or -1, value: set or -1 */
  EYD_CFG_FENCE_SETTLED = 7,  /* value: agents whose fence is in force in every slice */
  EYD_CFG_REQ_HEADER    = 8,  /* index: agent, value: address of a request header just taken */
  EYD_CFG_PART_WAYS     = 9,  /* index: partition, value: way mask written to PART_WAYS;
                                 index -1: any line may be a victim */
  EYD_CFG_FENCE_WINDOW  = 10, /* value: agents whose answers from now on may be used or
                                 dropped, until their fence comes */
  EYD_CFG_RSP_LOSSY     = 11  /* value: agents whose response-plane egress may have
                                 discarded, or still holds, a message for them */
};

/* opcodes, as in eyd_pkg */
enum eyd_opcode {
  EYD_OP_GETS         = 0x01,
  EYD_OP_GETM         = 0x02,
  EYD_OP_PUTS         = 0x03,
  EYD_OP_PUTM         = 0x04,
  EYD_OP_FWD_GETS     = 0x10,
  EYD_OP_FWD_GETM     = 0x11,
  EYD_OP_INV          = 0x12,
  EYD_OP_PUT_ACK      = 0x13,
  EYD_OP_INV_SET      = 0x14,
  EYD_OP_INV_ACK      = 0x20,
  EYD_OP_DATA         = 0x21,
  EYD_OP_INV_SET_DATA = 0x22,
  EYD_OP_INV_SET_ACK  = 0x23,
  EYD_OP_DATA_RSP     = 0x30,
  EYD_OP_ERR_RSP      = 0x31,
  EYD_OP_DMA_READ     = 0x40,
  EYD_OP_DMA_WRITE    = 0x41,
  EYD_OP_DMA_RDATA    = 0x50,
  EYD_OP_DMA_WACK     = 0x51,
  EYD_OP_DMA_ERR      = 0x52
};

/* directory states, as dir_state_e */
enum eyd_dir_state {
  EYD_DIR_I = 0,
  EYD_DIR_V = 1,
  EYD_DIR_S = 2,
  EYD_DIR_E = 3,
  EYD_DIR_M = 4
};

/* ==========================================================================
 * Plain C interface
 * ========================================================================== */

/* header beat is 8 words, a line is 16 words, word i holds bits [32i+31:32i] */
void        eyd_ref_init(int sets);
void        eyd_ref_reset(void);
int         eyd_ref_request(int port, const uint32_t *hdr, const uint32_t *line);
int         eyd_ref_dma_beat(int port, const uint32_t *beat);
int         eyd_ref_response(int plane, int port, const uint32_t *hdr, const uint32_t *line);
int         eyd_ref_memory(int slice, int event, uint64_t addr, int flag, const uint32_t *line);
int         eyd_ref_config(int item, int index, uint64_t value);
int         eyd_ref_final(void);
int         eyd_ref_dir(uint64_t addr, int *state, int *owner, int *sharers, int *dirty, int *poison);
int         eyd_ref_line(uint64_t addr, uint32_t *line);
int         eyd_ref_maint(int op, uint64_t first, uint64_t last, int all, int slices);
int         eyd_ref_maint_done(void);
long long   eyd_ref_set_line(int slice, int set, int k);
int         eyd_ref_dir_check(uint64_t addr, int present, int state, int owner, int sharers,
                              int dirty, int poison);
int         eyd_ref_hypotheses(uint64_t addr);
long        eyd_ref_rogue_dropped(void);
long        eyd_ref_duplicates(void);
const char *eyd_ref_error(void);
void        eyd_ref_stats(long *requests, long *checks, long *max_hyps, long *dropped);

#ifdef __cplusplus
}
#endif

#endif
