/* Kapok-SC configuration registers */

#ifndef KSC_REGS_H
#define KSC_REGS_H

/* Global register offsets */
#define KSC_ID                      0x000u
#define KSC_STATUS                  0x004u
#define KSC_SCRUB_INTERVAL          0x008u
#define KSC_SLOT_OWNER0             0x00Cu
#define KSC_SLOT_OWNER1             0x010u
#define KSC_INJECT_RF               0x014u
#define KSC_INJECT_MASK             0x018u
#define KSC_UNOWNED                 0x01Cu
#define KSC_WINDOW                  0x020u
#define KSC_SLOT_OWNER2             0x024u
#define KSC_SLOT_OWNER3             0x028u

/* Partition register block */
#define KSC_NUM_PARTS               4u
#define KSC_PART_BASE               0x100u
#define KSC_PART_STRIDE             0x040u
#define KSC_PART(p, reg)            (KSC_PART_BASE + KSC_PART_STRIDE * (p) + (reg))

/* Partition register offsets */
#define KSC_P_CTRL                  0x00u
#define KSC_P_CMD                   0x04u
#define KSC_P_STATE                 0x08u
#define KSC_P_FAULT                 0x0Cu
#define KSC_P_BUDGET                0x10u
#define KSC_P_CU_MIN                0x14u
#define KSC_P_TAG_QUOTA             0x18u
#define KSC_P_REGION                0x1Cu
#define KSC_P_WD_STARVE             0x20u
#define KSC_P_WD_PROGRESS           0x24u
#define KSC_P_ECC_CORRECTED         0x28u
#define KSC_P_ISSUED                0x2Cu
#define KSC_P_RECLAIMED             0x30u
#define KSC_P_TAGS                  0x34u

/* ID */
#define KSC_ID_VALUE                0x4B534301u

/* STATUS */
#define KSC_STATUS_INIT_DONE_SHIFT  0u
#define KSC_STATUS_INIT_DONE_MASK   0x00000001u
#define KSC_STATUS_SUBCORE1_SHIFT   1u
#define KSC_STATUS_SUBCORE1_MASK    0x00000002u

/* SCRUB_INTERVAL */
#define KSC_SCRUB_INTERVAL_SHIFT    0u
#define KSC_SCRUB_INTERVAL_MASK     0x0000FFFFu
#define KSC_SCRUB_INTERVAL_RESET    256u

/* SLOT_OWNER0/1 (sub-core 0), SLOT_OWNER2/3 (sub-core 1): two bits per slot, 16 slots per register */
#define KSC_SLOT_OWNER_BITS         2u
#define KSC_SLOT_OWNER_MASK         0x3u
#define KSC_SLOT_OWNER_REG(slot)    (((slot) < 16u) ? KSC_SLOT_OWNER0 : KSC_SLOT_OWNER1)
#define KSC_SLOT_OWNER_SC_REG(sc, slot) \
  ((sc) ? (((slot) < 16u) ? KSC_SLOT_OWNER2 : KSC_SLOT_OWNER3) : KSC_SLOT_OWNER_REG(slot))
#define KSC_SLOT_OWNER_SHIFT(slot)  (KSC_SLOT_OWNER_BITS * ((slot) & 15u))
#define KSC_SLOT_OWNER0_RESET       0x55550000u
#define KSC_SLOT_OWNER1_RESET       0xFFFFAAAAu
#define KSC_SLOT_OWNER2_RESET       0x55550000u
#define KSC_SLOT_OWNER3_RESET       0xFFFFAAAAu

/* INJECT_RF */
#define KSC_INJECT_RF_BANK_SHIFT    0u
#define KSC_INJECT_RF_BANK_MASK     0x00000003u
#define KSC_INJECT_RF_ROW_SHIFT     2u
#define KSC_INJECT_RF_ROW_MASK      0x000001FCu
#define KSC_INJECT_RF_WORD_SHIFT    9u
#define KSC_INJECT_RF_WORD_MASK     0x00003E00u
#define KSC_INJECT_RF_BIT0_SHIFT    14u
#define KSC_INJECT_RF_BIT0_MASK     0x000FC000u
#define KSC_INJECT_RF_BIT1_SHIFT    20u
#define KSC_INJECT_RF_BIT1_MASK     0x03F00000u
#define KSC_INJECT_RF_TWO_BITS_SHIFT 26u
#define KSC_INJECT_RF_TWO_BITS_MASK 0x04000000u
#define KSC_INJECT_RF_VERIFY_SHIFT  27u
#define KSC_INJECT_RF_VERIFY_MASK   0x08000000u
#define KSC_INJECT_RF_SUBCORE_SHIFT 28u
#define KSC_INJECT_RF_SUBCORE_MASK  0x10000000u
#define KSC_INJECT_RF_MAX_BIT       38u

/* INJECT_MASK */
#define KSC_INJECT_MASK_SLOT_SHIFT  0u
#define KSC_INJECT_MASK_SLOT_MASK   0x0000001Fu
#define KSC_INJECT_MASK_STACK_SHIFT 5u
#define KSC_INJECT_MASK_STACK_MASK  0x00000020u
#define KSC_INJECT_MASK_ENTRY_SHIFT 6u
#define KSC_INJECT_MASK_ENTRY_MASK  0x000003C0u
#define KSC_INJECT_MASK_SUBCORE_SHIFT 10u
#define KSC_INJECT_MASK_SUBCORE_MASK 0x00000400u

/* UNOWNED */
#define KSC_UNOWNED_MEM_SHIFT       0u
#define KSC_UNOWNED_MEM_MASK        0x00000001u
#define KSC_UNOWNED_ECC_SHIFT       1u
#define KSC_UNOWNED_ECC_MASK        0x00000002u

/* WINDOW */
#define KSC_WINDOW_SHIFT            0u
#define KSC_WINDOW_MASK             0x000003FFu

/* CTRL */
#define KSC_CTRL_LEVEL_SHIFT        0u
#define KSC_CTRL_LEVEL_MASK         0x00000003u
#define KSC_CTRL_SLACK_EN_SHIFT     4u
#define KSC_CTRL_SLACK_EN_MASK      0x00000010u
#define KSC_CTRL_IRQ_EN_SHIFT       8u
#define KSC_CTRL_IRQ_EN_MASK        0x00000100u

/* CMD: write one command bit at a time */
#define KSC_CMD_ENABLE_SHIFT        0u
#define KSC_CMD_ENABLE_MASK         0x00000001u
#define KSC_CMD_DRAIN_SHIFT         1u
#define KSC_CMD_DRAIN_MASK          0x00000002u
#define KSC_CMD_KILL_SHIFT          2u
#define KSC_CMD_KILL_MASK           0x00000004u

/* STATE */
#define KSC_STATE_STATE_SHIFT       0u
#define KSC_STATE_STATE_MASK        0x00000007u
#define KSC_STATE_HALTED_SHIFT      3u
#define KSC_STATE_HALTED_MASK       0x00000008u
#define KSC_STATE_CLASS_SHIFT       4u
#define KSC_STATE_CLASS_MASK        0x00000070u
#define KSC_STATE_SUBCORE_SHIFT     7u
#define KSC_STATE_SUBCORE_MASK      0x00000080u

/* Partition states */
#define KSC_PART_DISABLED           0u
#define KSC_PART_RUNNING            1u
#define KSC_PART_DRAINING           2u
#define KSC_PART_KILLING            3u
#define KSC_PART_HALTING            4u
#define KSC_PART_HALTED             5u

/* Fatal fault classes */
#define KSC_FAULT_CLASS_NONE        0u
#define KSC_FAULT_CLASS_ECC_DOUBLE  1u
#define KSC_FAULT_CLASS_MASK_PARITY 2u
#define KSC_FAULT_CLASS_PRED_PARITY 3u
#define KSC_FAULT_CLASS_SUBSET      4u
#define KSC_FAULT_CLASS_REGION      5u

/* FAULT: sticky, write one to clear */
#define KSC_FAULT_ECC_DOUBLE_SHIFT  0u
#define KSC_FAULT_ECC_DOUBLE_MASK   0x00000001u
#define KSC_FAULT_MASK_PARITY_SHIFT 1u
#define KSC_FAULT_MASK_PARITY_MASK  0x00000002u
#define KSC_FAULT_PRED_PARITY_SHIFT 2u
#define KSC_FAULT_PRED_PARITY_MASK  0x00000004u
#define KSC_FAULT_SUBSET_SHIFT      3u
#define KSC_FAULT_SUBSET_MASK       0x00000008u
#define KSC_FAULT_REGION_SHIFT      4u
#define KSC_FAULT_REGION_MASK       0x00000010u
#define KSC_FAULT_STARVE_SHIFT      8u
#define KSC_FAULT_STARVE_MASK       0x00000100u
#define KSC_FAULT_PROGRESS_SHIFT    9u
#define KSC_FAULT_PROGRESS_MASK     0x00000200u
#define KSC_FAULT_FATAL_MASK        0x0000001Fu

/* BUDGET */
#define KSC_BUDGET_SHIFT            0u
#define KSC_BUDGET_MASK             0x000007FFu
#define KSC_BUDGET_RESET            256u
#define KSC_BUDGET_TOTAL            1024u

/* CU_MIN */
#define KSC_CU_MIN_SHIFT            0u
#define KSC_CU_MIN_MASK             0x0000000Fu
#define KSC_CU_MIN_RESET            2u
#define KSC_CU_MIN_TOTAL            8u

/* TAG_QUOTA */
#define KSC_TAG_QUOTA_SHIFT         0u
#define KSC_TAG_QUOTA_MASK          0x0000007Fu
#define KSC_TAG_QUOTA_RESET         16u
#define KSC_TAG_QUOTA_TOTAL         64u

/* REGION, in blocks of eight warp registers */
#define KSC_REGION_BASE_SHIFT       0u
#define KSC_REGION_BASE_MASK        0x0000007Fu
#define KSC_REGION_LIMIT_SHIFT      16u
#define KSC_REGION_LIMIT_MASK       0x007F0000u
#define KSC_REGION_BLOCKS           64u

/* WD_STARVE, WD_PROGRESS */
#define KSC_WD_LIMIT_SHIFT          0u
#define KSC_WD_LIMIT_MASK           0x0000FFFFu

/* ECC_CORRECTED: any write clears it */
#define KSC_ECC_CORRECTED_SHIFT     0u
#define KSC_ECC_CORRECTED_MASK      0x0000FFFFu

/* ISSUED, RECLAIMED: sub-core 0 in the low half, sub-core 1 in the high half */
#define KSC_ISSUED_SHIFT            0u
#define KSC_ISSUED_MASK             0x000007FFu
#define KSC_ISSUED_SUBCORE1_SHIFT   16u
#define KSC_ISSUED_SUBCORE1_MASK    0x07FF0000u
#define KSC_ISSUED_SC_SHIFT(sc)     (16u * (sc))

/* TAGS */
#define KSC_TAGS_SHIFT              0u
#define KSC_TAGS_MASK               0x0000007Fu

#endif /* KSC_REGS_H */
