/* Sawfish-LSU configuration registers */
#ifndef SFL_LSU_REGS_H
#define SFL_LSU_REGS_H

/* Register offsets (bytes, 32-bit registers) */
#define SFL_LSU_REG_MODEL           0x00u
#define SFL_LSU_REG_CTRL            0x04u
#define SFL_LSU_REG_LQ_LIMIT        0x08u
#define SFL_LSU_REG_SQ_LIMIT        0x0Cu
#define SFL_LSU_REG_MSHR_LIMIT      0x10u
#define SFL_LSU_REG_WAY_ENABLE      0x14u
#define SFL_LSU_REG_ACTIVE_OFFSET   0x20u
#define SFL_LSU_REG_STATUS          0x40u
#define SFL_LSU_REG_BUILD           0x44u

/* Read-only copies of the active set */
#define SFL_LSU_REG_ACTIVE_MODEL      (SFL_LSU_REG_ACTIVE_OFFSET + SFL_LSU_REG_MODEL)
#define SFL_LSU_REG_ACTIVE_CTRL       (SFL_LSU_REG_ACTIVE_OFFSET + SFL_LSU_REG_CTRL)
#define SFL_LSU_REG_ACTIVE_LQ_LIMIT   (SFL_LSU_REG_ACTIVE_OFFSET + SFL_LSU_REG_LQ_LIMIT)
#define SFL_LSU_REG_ACTIVE_SQ_LIMIT   (SFL_LSU_REG_ACTIVE_OFFSET + SFL_LSU_REG_SQ_LIMIT)
#define SFL_LSU_REG_ACTIVE_MSHR_LIMIT (SFL_LSU_REG_ACTIVE_OFFSET + SFL_LSU_REG_MSHR_LIMIT)
#define SFL_LSU_REG_ACTIVE_WAY_ENABLE (SFL_LSU_REG_ACTIVE_OFFSET + SFL_LSU_REG_WAY_ENABLE)

/* MODEL */
#define SFL_LSU_MODEL_SHIFT         0u
#define SFL_LSU_MODEL_MASK          0x00000001u
#define SFL_LSU_MODEL_RVWMO         0u
#define SFL_LSU_MODEL_TSO           1u

/* CTRL */
#define SFL_LSU_CTRL_FWD_DISABLE_SHIFT  0u
#define SFL_LSU_CTRL_FWD_DISABLE_MASK   0x00000001u
#define SFL_LSU_CTRL_MDP_DISABLE_SHIFT  1u
#define SFL_LSU_CTRL_MDP_DISABLE_MASK   0x00000002u

/* Limits */
#define SFL_LSU_LQ_LIMIT_SHIFT      0u
#define SFL_LSU_LQ_LIMIT_MASK       0x0000007Fu
#define SFL_LSU_SQ_LIMIT_SHIFT      0u
#define SFL_LSU_SQ_LIMIT_MASK       0x0000003Fu
#define SFL_LSU_MSHR_LIMIT_SHIFT    0u
#define SFL_LSU_MSHR_LIMIT_MASK     0x0000000Fu

/* WAY_ENABLE: one bit per way, bits at and above the built way count read zero */
#define SFL_LSU_WAY_ENABLE_SHIFT    0u
#define SFL_LSU_WAY_ENABLE_MASK     0x000000FFu

/* STATUS */
#define SFL_LSU_STATUS_BUSY_SHIFT       0u
#define SFL_LSU_STATUS_BUSY_MASK        0x00000001u
#define SFL_LSU_STATUS_REJECTED_SHIFT   1u
#define SFL_LSU_STATUS_REJECTED_MASK    0x00000002u

/* BUILD */
#define SFL_LSU_BUILD_LQ_DEPTH_SHIFT    0u
#define SFL_LSU_BUILD_LQ_DEPTH_MASK     0x000000FFu
#define SFL_LSU_BUILD_SQ_DEPTH_SHIFT    8u
#define SFL_LSU_BUILD_SQ_DEPTH_MASK     0x0000FF00u
#define SFL_LSU_BUILD_MSHR_COUNT_SHIFT  16u
#define SFL_LSU_BUILD_MSHR_COUNT_MASK   0x00FF0000u
#define SFL_LSU_BUILD_NUM_WAYS_SHIFT    24u
#define SFL_LSU_BUILD_NUM_WAYS_MASK     0xFF000000u

/* Reset values of the default build. The limits and the way mask reset to the
   build sizes, which other builds report in BUILD. */
#define SFL_LSU_MODEL_RESET         SFL_LSU_MODEL_RVWMO
#define SFL_LSU_CTRL_RESET          0x00000000u
#define SFL_LSU_LQ_LIMIT_RESET      64u
#define SFL_LSU_SQ_LIMIT_RESET      48u
#define SFL_LSU_MSHR_LIMIT_RESET    12u
#define SFL_LSU_WAY_ENABLE_RESET    0x000000FFu
#define SFL_LSU_STATUS_RESET        0x00000000u
#define SFL_LSU_BUILD_RESET         0x080C3040u

#endif /* SFL_LSU_REGS_H */
