/* =============================================================================
 * bw_regs.h : Bilgewater-ACL register offsets, fields and reset values
 * ============================================================================= */

#ifndef BW_REGS_H
#define BW_REGS_H

/* =============================================================================
 * Offsets
 * ============================================================================= */

#define BW_REG_ID               0x000u
#define BW_REG_VERSION          0x004u
#define BW_REG_CONFIG0          0x008u
#define BW_REG_CONFIG1          0x00Cu
#define BW_REG_CONFIG2          0x010u
#define BW_REG_CONFIG3          0x014u
#define BW_REG_CONFIG4          0x018u
#define BW_REG_CONFIG5          0x01Cu
#define BW_REG_CTRL             0x020u
#define BW_REG_STATUS           0x024u
#define BW_REG_EPOCH            0x028u
#define BW_REG_SEQ_DONE         0x02Cu
#define BW_REG_CMD_ERR          0x030u
#define BW_REG_DRAIN_COUNT      0x034u
#define BW_REG_DRAIN_WAIT       0x038u
#define BW_REG_WRITES           0x03Cu
#define BW_REG_IRQ_STATUS       0x040u
#define BW_REG_IRQ_ENABLE       0x044u
#define BW_REG_CONFIG6          0x048u
#define BW_REG_TOEPLITZ_KEY(n)  (0x080u + 4u * (n))   /* n = 0 to 9 */
#define BW_REG_ADMIT_LO         0x100u
#define BW_REG_ADMIT_HI         0x104u
#define BW_REG_RESULT_LO        0x108u
#define BW_REG_RESULT_HI        0x10Cu
#define BW_REG_MSLOT_LO         0x110u
#define BW_REG_MSLOT_HI         0x114u
#define BW_REG_EXC_COUNT(code)  (0x180u + 4u * (code)) /* code = 0 to 16 */
#define BW_REG_ECC_LOG_HEAD     0x200u
#define BW_REG_ECC_LOG_STATUS   0x204u
#define BW_REG_ECC_LOG_POP      0x208u
#define BW_REG_ECC_COUNT_SEL    0x20Cu
#define BW_REG_ECC_COUNT        0x210u
#define BW_REG_SCRUB_PASSES     0x214u
#define BW_REG_SCRUB_POS        0x218u
#define BW_REG_RULE_SEL         0x300u
#define BW_REG_RULE_CNT_LO      0x304u
#define BW_REG_RULE_CNT_HI      0x308u

#define BW_TOEPLITZ_KEY_REGS    10u
#define BW_EXC_COUNTERS         17u

/* =============================================================================
 * Constant and reset values
 * ============================================================================= */

#define BW_ID_VALUE             0x42574143u   /* "BWAC" */
#define BW_VERSION_VALUE        0x00010000u
#define BW_CTRL_RESET           0x00000001u
#define BW_IRQ_ENABLE_RESET     0x00000000u

/* Microsoft RSS verification key, register n holds key bytes 4n to 4n+3 */
#define BW_TOEPLITZ_KEY0_RESET  0x6d5a56dau
#define BW_TOEPLITZ_KEY1_RESET  0x255b0ec2u
#define BW_TOEPLITZ_KEY2_RESET  0x4167253du
#define BW_TOEPLITZ_KEY3_RESET  0x43a38fb0u
#define BW_TOEPLITZ_KEY4_RESET  0xd0ca2bcbu
#define BW_TOEPLITZ_KEY5_RESET  0xae7b30b4u
#define BW_TOEPLITZ_KEY6_RESET  0x77cb2da3u
#define BW_TOEPLITZ_KEY7_RESET  0x8030f20cu
#define BW_TOEPLITZ_KEY8_RESET  0x6a42b73bu
#define BW_TOEPLITZ_KEY9_RESET  0xbeac01fau

/* =============================================================================
 * Bank numbers, as ECC_LOG_HEAD, ECC_COUNT_SEL, SCRUB_POS and command words
 * carry them
 * ============================================================================= */

#define BW_BANKS                84u
#define BW_BANK_PROFILE         0u
#define BW_BANK_VRF             1u
#define BW_BANK_LPM_L0          2u
#define BW_BANK_LPM_N(stage)    (2u + (stage))   /* stages 1, 2 (IPv4) and 4 to 14 */
#define BW_BANK_LPM_RES         18u
#define BW_BANK_EM_H0           19u
#define BW_BANK_EM_H1           20u
#define BW_BANK_EM_F0           21u
#define BW_BANK_EM_F1           22u
#define BW_BANK_EM_HSTASH       23u
#define BW_BANK_EM_FSTASH       24u
#define BW_BANK_ACL_ROOT        25u
#define BW_BANK_ACL_NODE(level) (26u + (level))  /* level 0 to 7 */
#define BW_BANK_ACL_HASH(level) (34u + (level))
#define BW_BANK_ACL_LEAF(slot)  (42u + (slot))   /* slot 0 to 7 */
#define BW_BANK_ECMP(stage)     (50u + (stage))  /* stage 0 to 3 */
#define BW_BANK_LPM_L0P         54u
#define BW_BANK_LPM_P(stage)    (54u + (stage))  /* stages 1 to 3 (IPv4) and 4 to 15 */
#define BW_BANK_LPM_V6N(stage)  (69u + (stage))  /* stage 1 to 3 */
#define BW_BANK_LPM_V6P(stage)  (72u + (stage))  /* stage 1 to 3 */
#define BW_BANK_ACL_DESC(level) (76u + (level))  /* level 0 to 7 */

/* walk arrays that no build has: IPv4 stage 3 and stage 15 */
#define BW_BANK_ABSENT_V4N3     5u
#define BW_BANK_ABSENT_N15      17u

/* =============================================================================
 * Fields
 * ============================================================================= */

/* CONFIG0 */
#define BW_CONFIG0_ACL_RULES_SHIFT      0u
#define BW_CONFIG0_ACL_RULES_MASK       0x0000FFFFu
#define BW_CONFIG0_EM_ENTRIES_SHIFT     16u
#define BW_CONFIG0_EM_ENTRIES_MASK      0xFFFF0000u

/* CONFIG1 */
#define BW_CONFIG1_PORTS_SHIFT          0u
#define BW_CONFIG1_PORTS_MASK           0x000000FFu
#define BW_CONFIG1_VRF_BITS_SHIFT       8u
#define BW_CONFIG1_VRF_BITS_MASK        0x0000FF00u
#define BW_CONFIG1_ECMP_MEMBERS_SHIFT   16u
#define BW_CONFIG1_ECMP_MEMBERS_MASK    0x00FF0000u
#define BW_CONFIG1_ACL_TABLES_SHIFT     24u
#define BW_CONFIG1_ACL_TABLES_MASK      0xFF000000u

/* CONFIG2 */
#define BW_CONFIG2_ECMP_GROUPS_SHIFT    0u
#define BW_CONFIG2_ECMP_GROUPS_MASK     0x0000FFFFu
#define BW_CONFIG2_RES_FIFO_SHIFT       16u
#define BW_CONFIG2_RES_FIFO_MASK        0x00FF0000u
#define BW_CONFIG2_CMD_QUEUE_SHIFT      24u
#define BW_CONFIG2_CMD_QUEUE_MASK       0xFF000000u

/* CONFIG3 */
#define BW_CONFIG3_LPM_N1_AW_SHIFT      0u
#define BW_CONFIG3_LPM_N1_AW_MASK       0x000000FFu
#define BW_CONFIG3_LPM_N2_AW_SHIFT      8u
#define BW_CONFIG3_LPM_N2_AW_MASK       0x0000FF00u
#define BW_CONFIG3_LPM_N3_AW_SHIFT      16u
#define BW_CONFIG3_LPM_N3_AW_MASK       0x00FF0000u
#define BW_CONFIG3_LPM_DEEP_AW_SHIFT    24u
#define BW_CONFIG3_LPM_DEEP_AW_MASK     0xFF000000u

/* CONFIG4 */
#define BW_CONFIG4_LPM_RES_AW_SHIFT     0u
#define BW_CONFIG4_LPM_RES_AW_MASK      0x000000FFu
#define BW_CONFIG4_EM_HOST_AW_SHIFT     8u
#define BW_CONFIG4_EM_HOST_AW_MASK      0x0000FF00u
#define BW_CONFIG4_EM_FLOW_AW_SHIFT     16u
#define BW_CONFIG4_EM_FLOW_AW_MASK      0x00FF0000u
#define BW_CONFIG4_EM_STASH_SHIFT       24u
#define BW_CONFIG4_EM_STASH_MASK        0xFF000000u

/* CONFIG5 */
#define BW_CONFIG5_ACL_NODE_AW_SHIFT    0u
#define BW_CONFIG5_ACL_NODE_AW_MASK     0x000000FFu
#define BW_CONFIG5_ACL_HASH_AW_SHIFT    8u
#define BW_CONFIG5_ACL_HASH_AW_MASK     0x0000FF00u
#define BW_CONFIG5_ACL_LEAF_AW_SHIFT    16u
#define BW_CONFIG5_ACL_LEAF_AW_MASK     0x00FF0000u
#define BW_CONFIG5_RB_QUEUE_SHIFT       24u
#define BW_CONFIG5_RB_QUEUE_MASK        0xFF000000u

/* CONFIG6 */
#define BW_CONFIG6_ACL_DESC_AW_SHIFT    0u
#define BW_CONFIG6_ACL_DESC_AW_MASK     0x000000FFu
#define BW_CONFIG6_BANKS_SHIFT          8u
#define BW_CONFIG6_BANKS_MASK           0x0000FF00u

/* VERSION */
#define BW_VERSION_MINOR_SHIFT          0u
#define BW_VERSION_MINOR_MASK           0x0000FFFFu
#define BW_VERSION_MAJOR_SHIFT          16u
#define BW_VERSION_MAJOR_MASK           0xFFFF0000u

/* CTRL */
#define BW_CTRL_ADMIT_EN                0x00000001u
#define BW_CTRL_SCRUB_EN                0x00000002u

/* STATUS */
#define BW_STATUS_INIT_DONE             0x00000001u
#define BW_STATUS_DRAIN_PENDING         0x00000002u
#define BW_STATUS_QUEUE_LEVEL_SHIFT     8u
#define BW_STATUS_QUEUE_LEVEL_MASK      0x0000FF00u
#define BW_STATUS_RB_LEVEL_SHIFT        16u
#define BW_STATUS_RB_LEVEL_MASK         0x00FF0000u

/* EPOCH */
#define BW_EPOCH_MASK                   0x0000FFFFu

/* CMD_ERR */
#define BW_CMD_ERR_CODE_SHIFT           0u
#define BW_CMD_ERR_CODE_MASK            0x000000FFu
#define BW_CMD_ERR_COUNT_SHIFT          8u
#define BW_CMD_ERR_COUNT_MASK           0xFFFFFF00u

/* IRQ_STATUS and IRQ_ENABLE */
#define BW_IRQ_DRAIN_DONE               0x00000001u
#define BW_IRQ_CMD_ERR                  0x00000002u
#define BW_IRQ_SEQ_DONE                 0x00000004u
#define BW_IRQ_ECC_SBE                  0x00000008u
#define BW_IRQ_ECC_DBE                  0x00000010u
#define BW_IRQ_SCRUB_FIXED              0x00000020u
#define BW_IRQ_LOG_OVERFLOW             0x00000040u
#define BW_IRQ_ALL                      0x0000007Fu

/* ECC_LOG_HEAD */
#define BW_ECC_LOG_HEAD_VALID           0x00000001u
#define BW_ECC_LOG_HEAD_DBE             0x00000002u
#define BW_ECC_LOG_HEAD_BANK_SHIFT      2u
#define BW_ECC_LOG_HEAD_BANK_MASK       0x000001FCu
#define BW_ECC_LOG_HEAD_ADDR_SHIFT      9u
#define BW_ECC_LOG_HEAD_ADDR_MASK       0x1FFFFE00u

/* ECC_LOG_STATUS */
#define BW_ECC_LOG_STATUS_LEVEL_SHIFT   0u
#define BW_ECC_LOG_STATUS_LEVEL_MASK    0x000000FFu
#define BW_ECC_LOG_STATUS_OVERFLOW      0x00000100u

/* ECC_COUNT_SEL and ECC_COUNT */
#define BW_ECC_COUNT_SEL_MASK           0x0000007Fu
#define BW_ECC_COUNT_SBE_SHIFT          0u
#define BW_ECC_COUNT_SBE_MASK           0x0000FFFFu
#define BW_ECC_COUNT_DBE_SHIFT          16u
#define BW_ECC_COUNT_DBE_MASK           0xFFFF0000u

/* SCRUB_POS */
#define BW_SCRUB_POS_ADDR_SHIFT         0u
#define BW_SCRUB_POS_ADDR_MASK          0x000FFFFFu
#define BW_SCRUB_POS_BANK_SHIFT         24u
#define BW_SCRUB_POS_BANK_MASK          0x7F000000u

/* RULE_SEL and RULE_CNT_HI */
#define BW_RULE_SEL_RULE_MASK           0x00000FFFu
#define BW_RULE_SEL_READY               0x80000000u
#define BW_RULE_CNT_HI_COUNT_MASK       0x0000FFFFu
#define BW_RULE_CNT_HI_READY            0x80000000u
#define BW_RULE_SNAP_CYCLES             80u

#endif /* BW_REGS_H */
