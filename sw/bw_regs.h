#ifndef BW_REGS_H
#define BW_REGS_H

/* REGISTER OFFSETS */
#define BW_ID              0x000u
#define BW_VERSION         0x004u
#define BW_BUILD           0x008u
#define BW_CTRL            0x010u
#define BW_STATUS          0x014u
#define BW_FAULT_INDEX     0x018u
#define BW_IRQ_ENABLE      0x01Cu
#define BW_IRQ_STATUS      0x020u
#define BW_RING_BASE_LO    0x030u
#define BW_RING_BASE_HI    0x034u
#define BW_RING_SIZE       0x038u
#define BW_RING_HEAD       0x03Cu
#define BW_RING_TAIL       0x040u
#define BW_PERF(i)         (0x080u + 4u * (i))

#define BW_VIEWS           0x100u
#define BW_MAP_SIZE        0x104u
#define BW_CHANNELS        0x108u
#define BW_HYPS            0x10Cu
#define BW_WINDOW          0x110u
#define BW_TILE            0x114u
#define BW_SIG_K           0x118u
#define BW_SH_DEGREE       0x11Cu
#define BW_LAG             0x120u
#define BW_HAM_THRESH      0x124u
#define BW_INVD_BASE       0x130u
#define BW_INVD_STEP       0x134u
#define BW_INVD_SCALE      0x138u
#define BW_INVD_OFFSET     0x13Cu
#define BW_TAU_F           0x140u
#define BW_TAU_D           0x144u
#define BW_BETA_X          0x148u
#define BW_BETA_F          0x14Cu
#define BW_BETA_D          0x150u
#define BW_EPSILON         0x154u
#define BW_QUAT_THRESH     0x158u
#define BW_REC_BASE_LO     0x160u
#define BW_REC_BASE_HI     0x164u
#define BW_TILE_TAB_BASE_LO 0x168u
#define BW_TILE_TAB_BASE_HI 0x16Cu
#define BW_PIX_TAB_BASE_LO 0x170u
#define BW_PIX_TAB_BASE_HI 0x174u
#define BW_REF_INV_FX      0x180u
#define BW_REF_INV_FY      0x184u
#define BW_REF_CX          0x188u
#define BW_REF_CY          0x18Cu
#define BW_REF_ROT(i)      (0x190u + 4u * (i))
#define BW_REF_TRANS(i)    (0x1B4u + 4u * (i))
#define BW_HOMO_M(v, i)    (0x200u + 0x40u * (v) + 4u * (i))
#define BW_HOMO_B(v, i)    (0x224u + 0x40u * (v) + 4u * (i))

/* IDENTIFICATION */
#define BW_ID_VALUE        0x42573347u
#define BW_BUILD_DCACHE    (1u << 0)
#define BW_BUILD_SAES      (1u << 1)
#define BW_BUILD_SH23      (1u << 2)
#define BW_BUILD_MX_DIM(r) (((r) >> 8) & 0xFFu)
#define BW_BUILD_PIPES(r)  (((r) >> 16) & 0xFFu)

/* CONTROL, STATUS AND INTERRUPT */
#define BW_CTRL_START      (1u << 0)
#define BW_STATUS_BUSY     (1u << 0)
#define BW_STATUS_DONE     (1u << 1)
#define BW_STATUS_FAULT(c) (1u << (4 + (c)))
#define BW_STATUS_FAULTS   0x1F0u
#define BW_IRQ_DONE        (1u << 0)
#define BW_IRQ_FAULT       (1u << 1)

/* FAULT CODES */
#define BW_FAULT_ILLEGAL   0
#define BW_FAULT_RANGE     1
#define BW_FAULT_QUAT      2
#define BW_FAULT_DECERR    3
#define BW_FAULT_SLVERR    4

/* PERFORMANCE COUNTERS */
#define BW_PERF_CYCLES     0
#define BW_PERF_RETIRED    1
#define BW_PERF_MX_ACTIVE  2
#define BW_PERF_SMP_SLICES 3
#define BW_PERF_GGU        4
#define BW_PERF_DC_LOOKUPS 5
#define BW_PERF_DC_HITS    6
#define BW_PERF_AXI_RD     7
#define BW_PERF_AXI_WR     8
#define BW_PERF_STALLS     9
#define BW_PERF_L0         10
#define BW_PERF_L1         11
#define BW_PERF_FULL       12
#define BW_PERF_RECORDS    13
#define BW_PERF_N          14

/* OPCODES */
#define BW_OPC_CONV        0x01u
#define BW_OPC_GEMM        0x02u
#define BW_OPC_NORM        0x03u
#define BW_OPC_ACT         0x04u
#define BW_OPC_REDUCE      0x05u
#define BW_OPC_BILINEAR    0x06u
#define BW_OPC_DMA_LOAD    0x08u
#define BW_OPC_DMA_STORE   0x09u
#define BW_OPC_FENCE       0x0Cu
#define BW_OPC_SET         0x0Du
#define BW_OPC_PATH_BEGIN  0x10u
#define BW_OPC_PATH_GATHER 0x11u
#define BW_OPC_PATH_DECIDE 0x12u
#define BW_OPC_PATH_EMIT   0x13u

/* COMMON INSTRUCTION FIELDS: bit position and width in the 128-bit word */
#define BW_I_OPC           0, 6
#define BW_I_PMASK         6, 3
#define BW_I_XSLOT         9, 4
#define BW_I_XUSE          13, 1
#define BW_I_RA_BASE       16, 13
#define BW_I_RA_LEN        29, 13
#define BW_I_RB_BASE       42, 13
#define BW_I_RB_LEN        55, 13
#define BW_I_W_BASE        68, 13
#define BW_I_W_LEN         81, 13
#define BW_I_NPIX          94, 7
#define BW_I_SEQF          101, 1
#define BW_I_OPS           102, 26

#define BW_PMASK_L0        1u
#define BW_PMASK_L1        2u
#define BW_PMASK_FULL      4u

#define BW_I_FENCE_END     102
#define BW_I_FENCE_FRAME   103
#define BW_I_DMA_TABLE     102
#define BW_I_SET_SLOT      6, 4
#define BW_I_SET_HALF      10, 1
#define BW_I_SET_DATA      64, 64

/* PARAMETER SLOT FIELDS */
#define BW_X_DRAM_BASE     0, 40
#define BW_X_DRAM_BYTES    40, 32
#define BW_X_OPS           72, 56

#define BW_SPM_WORDS       7168u
#define BW_MAX_NPIX        64u
#define BW_SLOTS           16u

/* Instructions are four little-endian 32-bit words, word 0 holding bits 31:0. */
typedef struct {
  unsigned int w[4];
} bw_instr_t;

static inline void bw_instr_put(bw_instr_t *instr, unsigned int lsb, unsigned int width,
                                unsigned long long value)
{
  unsigned int bit;
  for (bit = 0; bit < width; bit++) {
    unsigned int pos = lsb + bit;
    unsigned int mask = 1u << (pos & 31u);
    if ((value >> bit) & 1u)
      instr->w[pos >> 5] |= mask;
    else
      instr->w[pos >> 5] &= ~mask;
  }
}

#define BW_PUT(instr, field, value) bw_instr_put((instr), field, (value))

#endif
