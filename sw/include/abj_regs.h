#ifndef ABJ_REGS_H
#define ABJ_REGS_H

#include <stdint.h>

/* GLOBAL REGISTERS */
#define ABJ_ID              0x000u
#define ABJ_CAPS            0x004u
#define ABJ_CTRL            0x008u
#define ABJ_STATUS          0x00Cu
#define ABJ_ERR_STATUS      0x010u
#define ABJ_IRQ_STATUS      0x014u
#define ABJ_IRQ_ENABLE      0x018u
#define ABJ_JOB_TIMEOUT     0x01Cu
#define ABJ_DRAIN_TIMEOUT   0x020u
#define ABJ_IRQ_THRESHOLD   0x024u
#define ABJ_IRQ_TIMER       0x028u
#define ABJ_CPL_BASE_LO     0x040u
#define ABJ_CPL_BASE_HI     0x044u
#define ABJ_CPL_SIZE        0x048u
#define ABJ_CPL_PROD        0x04Cu
#define ABJ_CPL_CONS        0x050u
#define ABJ_CPL_CTRL        0x054u
#define ABJ_LOADER_WAIT     0x060u
#define ABJ_LOADER_WAIT_CLR 0x064u

/* SUBMISSION RING REGISTERS */
#define ABJ_QUEUES          4u
#define ABJ_Q_BASE(q)       (0x100u + 0x20u * (q))
#define ABJ_Q_BASE_LO(q)    (ABJ_Q_BASE(q) + 0x00u)
#define ABJ_Q_BASE_HI(q)    (ABJ_Q_BASE(q) + 0x04u)
#define ABJ_Q_SIZE(q)       (ABJ_Q_BASE(q) + 0x08u)
#define ABJ_Q_HEAD(q)       (ABJ_Q_BASE(q) + 0x0Cu)
#define ABJ_Q_TAIL(q)       (ABJ_Q_BASE(q) + 0x10u)
#define ABJ_Q_CTRL(q)       (ABJ_Q_BASE(q) + 0x14u)
#define ABJ_Q_STATUS(q)     (ABJ_Q_BASE(q) + 0x18u)

/* RESET VALUES */
#define ABJ_ID_VALUE        0x414A4201u
#define ABJ_CAPS_VALUE      0x00800804u

/* FIELDS */
#define ABJ_CTRL_QUIESCE            (1u << 0)

#define ABJ_STATUS_IDLE             (1u << 0)
#define ABJ_STATUS_FATAL            (1u << 1)
#define ABJ_STATUS_CPL_STOPPED      (1u << 2)
#define ABJ_STATUS_BG1_LOADED       (1u << 3)
#define ABJ_STATUS_BG2_LOADED       (1u << 4)
#define ABJ_STATUS_BUSY             (1u << 5)

#define ABJ_ERR_CPL_WRITE           (1u << 0)
#define ABJ_ERR_DRAIN_TIMEOUT       (1u << 1)
#define ABJ_ERR_FETCH_SHIFT         4
#define ABJ_ERR_FETCH(q)            (1u << (ABJ_ERR_FETCH_SHIFT + (q)))
#define ABJ_ERR_AXI_JOB_SHIFT       8
#define ABJ_ERR_AXI_JOB(q)          (1u << (ABJ_ERR_AXI_JOB_SHIFT + (q)))
#define ABJ_ERR_STATUS_MASK         0x00000FF3u

#define ABJ_IRQ_CPL                 (1u << 0)
#define ABJ_IRQ_ERR                 (1u << 1)
#define ABJ_IRQ_MASK                0x3u

#define ABJ_IRQ_THRESHOLD_MASK      0x0000FFFFu
#define ABJ_CPL_BASE_LO_MASK        0xFFFFFFE0u
#define ABJ_Q_BASE_LO_MASK          0xFFFFFFC0u
#define ABJ_BASE_HI_MASK            0x0000FFFFu
#define ABJ_SIZE_MASK               0x0000000Fu
#define ABJ_SIZE_MAX_LOG2           12u
#define ABJ_INDEX_MASK              0x0000FFFFu

#define ABJ_CPL_CTRL_ENABLE         (1u << 0)
#define ABJ_CPL_CTRL_RESTART        (1u << 1)

#define ABJ_Q_CTRL_ENABLE           (1u << 0)
#define ABJ_Q_CTRL_PRIORITY_SHIFT   4
#define ABJ_Q_CTRL_PRIORITY_MASK    (3u << ABJ_Q_CTRL_PRIORITY_SHIFT)
#define ABJ_Q_CTRL_ABORT            (1u << 8)

#define ABJ_Q_STATUS_ENABLED        (1u << 0)
#define ABJ_Q_STATUS_ABORTING       (1u << 1)
#define ABJ_Q_STATUS_FETCH_STOPPED  (1u << 2)

/* OPCODES AND STATUS CODES */
#define ABJ_OP_LDPC         1u
#define ABJ_OP_TURBO        2u
#define ABJ_OP_CODE_LOAD    3u
#define ABJ_OP_LDPC_ENC     4u

#define ABJ_ST_OK               0u
#define ABJ_ST_DESC_ERROR       1u
#define ABJ_ST_UNSUPPORTED      2u
#define ABJ_ST_ABORTED          3u
#define ABJ_ST_TIMEOUT          4u
#define ABJ_ST_SLVERR           5u
#define ABJ_ST_DECERR           6u
#define ABJ_ST_NO_CODE_TABLE    7u
#define ABJ_ST_TABLE_ERROR      8u

/* DESCRIPTOR WORD 0 */
#define ABJ_D_OPCODE_MASK       0xFFu
#define ABJ_D_BG2               (1u << 8)
#define ABJ_D_RV_SHIFT          9
#define ABJ_D_RV_MASK           (3u << ABJ_D_RV_SHIFT)
#define ABJ_D_QM_SHIFT          11
#define ABJ_D_QM_MASK           (0xFu << ABJ_D_QM_SHIFT)
#define ABJ_D_HARQ_SHIFT        15
#define ABJ_D_HARQ_MASK         (3u << ABJ_D_HARQ_SHIFT)
#define ABJ_D_OFFSET_SHIFT      17
#define ABJ_D_OFFSET_MASK       (3u << ABJ_D_OFFSET_SHIFT)
#define ABJ_D_STOP_SYN          (1u << 19)
#define ABJ_D_STOP_CRC          (1u << 20)
#define ABJ_D_MAXIT_SHIFT       21
#define ABJ_D_MAXIT_MASK        (0x1Fu << ABJ_D_MAXIT_SHIFT)
#define ABJ_D_TB_CRC16          (1u << 26)
#define ABJ_D_EXT_SCALE_SHIFT   16
#define ABJ_D_EXT_SCALE_MASK    (0xFu << ABJ_D_EXT_SCALE_SHIFT)
#define ABJ_D_CRC_SEL_SHIFT     26
#define ABJ_D_CRC_SEL_MASK      (3u << ABJ_D_CRC_SEL_SHIFT)

#define ABJ_HARQ_OFF            0u
#define ABJ_HARQ_FIRST          1u
#define ABJ_HARQ_COMBINE        2u

/* CODE TABLE HEADER */
#define ABJ_CODE_TABLE_MAGIC    0x4350444Cu
#define ABJ_BG1_EDGES           316u
#define ABJ_BG2_EDGES           197u
#define ABJ_BG1_ROWS            46u
#define ABJ_BG2_ROWS            42u
#define ABJ_BG1_COLS            68u
#define ABJ_BG2_COLS            52u

/* COMPLETION WORD 1 */
#define ABJ_C_STATUS_MASK       0xFFu
#define ABJ_C_QUEUE_SHIFT       8
#define ABJ_C_QUEUE_MASK        (3u << ABJ_C_QUEUE_SHIFT)
#define ABJ_C_OPCODE_SHIFT      16
#define ABJ_C_OPCODE_MASK       (0xFFu << ABJ_C_OPCODE_SHIFT)
#define ABJ_C_TB_CRC_OK         (1u << 24)
#define ABJ_C_CB_CRC_ALL        (1u << 25)
#define ABJ_C_HARQ_INCOMPLETE   (1u << 26)

/* CODE-BLOCK RESULT WORD 1 */
#define ABJ_CB_ITERATIONS_MASK  0x1Fu
#define ABJ_CB_CRC_OK           (1u << 5)
#define ABJ_CB_SYNDROME_OK      (1u << 6)
#define ABJ_CB_WEIGHT_SHIFT     8
#define ABJ_CB_WEIGHT_MASK      (0x7FFFu << ABJ_CB_WEIGHT_SHIFT)
#define ABJ_CB_DONE             (1u << 31)

/* MEMORY LAYOUTS, LITTLE-ENDIAN */
#define ABJ_DESC_BYTES          64u
#define ABJ_CPL_BYTES           32u
#define ABJ_CB_ENTRY_BYTES      16u

struct abj_ldpc_desc {
  uint32_t ctrl;
  uint32_t tag;
  uint32_t z_kprime;        /* [8:0] Z, [29:16] K' */
  uint32_t ncb_cb_layers;   /* [15:0] NCB, [23:16] NUM_CB, [31:24] LAYERS */
  uint64_t in_addr;
  uint64_t out_addr;
  uint64_t harq_rd_addr;
  uint64_t harq_wr_addr;
  uint64_t cb_addr;
  uint64_t order_addr;
};

struct abj_ldpc_enc_desc {
  uint32_t ctrl;
  uint32_t tag;
  uint32_t z_kprime;        /* [8:0] Z, [29:16] K' */
  uint32_t ncb_cb;          /* [15:0] NCB, [23:16] NUM_CB */
  uint64_t in_addr;
  uint64_t out_addr;
  uint32_t e0;              /* [23:0] */
  uint32_t e1;              /* [23:0] */
  uint32_t e_switch;        /* [7:0] first code block with E1 */
  uint32_t reserved[5];
};

struct abj_turbo_desc {
  uint32_t ctrl;
  uint32_t tag;
  uint32_t k;               /* [12:0] */
  uint32_t f1_f2;           /* [9:0] F1, [25:16] F2 */
  uint64_t in_addr;
  uint64_t out_addr;
  uint32_t reserved[8];
};

struct abj_code_load_desc {
  uint32_t ctrl;
  uint32_t tag;
  uint32_t reserved0[2];
  uint64_t table_addr;
  uint32_t reserved1[10];
};

struct abj_cpl_entry {
  uint32_t tag;
  uint32_t info;            /* status, queue, opcode, flags */
  uint32_t index_cb_done;   /* [15:0] INDEX, [31:16] CB_DONE */
  uint32_t iterations;      /* [15:0] sum, [23:16] maximum */
  uint32_t syndrome_weight;
  uint32_t decode_cycles;
  uint32_t hazard_stalls;
  uint32_t bank_stalls;
};

struct abj_cb_entry {
  uint32_t e;
  uint32_t result;
  uint32_t decode_cycles;
  uint32_t stalls;          /* [15:0] hazard, [31:16] bank */
};

#endif
