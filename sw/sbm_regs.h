#ifndef SBM_REGS_H
#define SBM_REGS_H

/* register offsets, bytes from the control port base */
#define SBM_REG_ID                  0x000u
#define SBM_REG_BUILD               0x004u
#define SBM_REG_STATUS              0x008u
#define SBM_REG_FREE_CELLS          0x00Cu
#define SBM_REG_ERR_STATUS          0x010u
#define SBM_REG_IRQ_ENABLE          0x014u
#define SBM_REG_MALFORMED           0x018u
#define SBM_REG_RESV_BASE           0x020u
#define SBM_REG_ALPHA_BASE          0x040u
#define SBM_REG_PORT_LEN_BASE       0x080u
#define SBM_REG_QUEUE_LEN_BASE      0x100u
#define SBM_REG_ADMIT_BASE          0x200u
#define SBM_REG_DROP_BASE           0x300u
#define SBM_REG_PUSHOUT_BASE        0x400u

#define SBM_REG_RESV(c)             (SBM_REG_RESV_BASE + 4u * (c))
#define SBM_REG_ALPHA(c)            (SBM_REG_ALPHA_BASE + 4u * (c))
#define SBM_REG_PORT_LEN(p)         (SBM_REG_PORT_LEN_BASE + 4u * (p))
#define SBM_REG_QUEUE_LEN(q)        (SBM_REG_QUEUE_LEN_BASE + 4u * (q))
#define SBM_REG_ADMITS(q)           (SBM_REG_ADMIT_BASE + 4u * (q))
#define SBM_REG_DROPS(q)            (SBM_REG_DROP_BASE + 4u * (q))
#define SBM_REG_PUSHOUTS(q)         (SBM_REG_PUSHOUT_BASE + 4u * (q))

/* geometry */
#define SBM_PORTS                   8
#define SBM_CLASSES                 8
#define SBM_QUEUES                  64
#define SBM_QUEUE(port, cls)        ((port) * SBM_CLASSES + (cls))

/* ID */
#define SBM_ID_VALUE                0x53424D31u

/* BUILD */
#define SBM_BUILD_PUSHOUT_SHIFT     0
#define SBM_BUILD_PUSHOUT_MASK      0x00000001u
#define SBM_BUILD_CELL_W_SHIFT      8
#define SBM_BUILD_CELL_W_MASK       0x00001F00u
#define SBM_BUILD_READ_LATENCY_SHIFT 16
#define SBM_BUILD_READ_LATENCY_MASK 0x000F0000u

/* STATUS */
#define SBM_STATUS_INIT_DONE_SHIFT  0
#define SBM_STATUS_INIT_DONE_MASK   0x00000001u

/* ERR_STATUS and IRQ_ENABLE share their bit positions */
#define SBM_ERR_MALFORMED_SHIFT     0
#define SBM_ERR_MALFORMED_MASK      0x00000001u
#define SBM_ERR_RESV_SHIFT          1
#define SBM_ERR_RESV_MASK           0x00000002u
#define SBM_ERR_APB_SHIFT           2
#define SBM_ERR_APB_MASK            0x00000004u
#define SBM_ERR_ALL_MASK            0x00000007u

/* RESV */
#define SBM_RESV_CELLS_SHIFT        0
#define SBM_RESV_CELLS_MASK         0x0001FFFFu

/* ALPHA, two's complement exponent */
#define SBM_ALPHA_EXP_SHIFT         0
#define SBM_ALPHA_EXP_MASK          0x0000000Fu
#define SBM_ALPHA_MIN               (-4)
#define SBM_ALPHA_MAX               4

/* reset values */
#define SBM_RST_ERR_STATUS          0x00000000u
#define SBM_RST_IRQ_ENABLE          0x00000000u
#define SBM_RST_MALFORMED           0x00000000u
#define SBM_RST_RESV                0x00000000u
#define SBM_RST_ALPHA               0x00000000u
#define SBM_RST_COUNTER             0x00000000u

/* verdict codes */
#define SBM_VERDICT_ADMIT           0
#define SBM_VERDICT_ADMIT_PUSHOUT   1
#define SBM_VERDICT_DROP_POLICY     2
#define SBM_VERDICT_DROP_THRESHOLD  3
#define SBM_VERDICT_DROP_MALFORMED  4

/* packets */
#define SBM_CELL_BYTES              128
#define SBM_MAX_LEN                 9216
#define SBM_MAX_CELLS               72

#endif
