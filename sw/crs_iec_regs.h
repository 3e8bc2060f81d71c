#ifndef CRS_IEC_REGS_H
#define CRS_IEC_REGS_H

/* Courser-IEC register map, interrupt causes and descriptor layout. Offsets are byte offsets
 * from the block's AXI4-Lite base. */

/* access types */
#define CRS_IEC_ACCESS_RO   0u
#define CRS_IEC_ACCESS_RW   1u
#define CRS_IEC_ACCESS_WO   2u
#define CRS_IEC_ACCESS_RW1C 3u

/* identification */
#define CRS_IEC_ID                      0x000u
#define CRS_IEC_ID_ACCESS               CRS_IEC_ACCESS_RO
#define CRS_IEC_ID_RESET                0x43525301u

#define CRS_IEC_INSTANCE                0x004u
#define CRS_IEC_INSTANCE_ACCESS         CRS_IEC_ACCESS_RO
#define CRS_IEC_INSTANCE_ID_SHIFT       0
#define CRS_IEC_INSTANCE_ID_MASK        0x00000003u

/* control */
#define CRS_IEC_CTRL                    0x008u
#define CRS_IEC_CTRL_ACCESS             CRS_IEC_ACCESS_RW
#define CRS_IEC_CTRL_RESET              0x00000004u
#define CRS_IEC_CTRL_TRIG_EN_SHIFT      0
#define CRS_IEC_CTRL_TRIG_EN_MASK       0x00000001u
#define CRS_IEC_CTRL_RING_EN_SHIFT      1
#define CRS_IEC_CTRL_RING_EN_MASK       0x00000002u
#define CRS_IEC_CTRL_SCRUB_EN_SHIFT     2
#define CRS_IEC_CTRL_SCRUB_EN_MASK      0x00000004u

#define CRS_IEC_COMMIT                  0x00Cu
#define CRS_IEC_COMMIT_ACCESS           CRS_IEC_ACCESS_RW
#define CRS_IEC_COMMIT_RESET            0x00000000u
#define CRS_IEC_COMMIT_REQUEST_SHIFT    0
#define CRS_IEC_COMMIT_REQUEST_MASK     0x00000001u
#define CRS_IEC_COMMIT_PENDING_SHIFT    0
#define CRS_IEC_COMMIT_PENDING_MASK     0x00000001u
#define CRS_IEC_COMMIT_REFUSED_SHIFT    1
#define CRS_IEC_COMMIT_REFUSED_MASK     0x00000002u

#define CRS_IEC_CMD                     0x010u
#define CRS_IEC_CMD_ACCESS              CRS_IEC_ACCESS_WO
#define CRS_IEC_CMD_BANK0_CLEAR_SHIFT   0
#define CRS_IEC_CMD_BANK0_CLEAR_MASK    0x00000001u
#define CRS_IEC_CMD_BANK1_CLEAR_SHIFT   1
#define CRS_IEC_CMD_BANK1_CLEAR_MASK    0x00000002u
#define CRS_IEC_CMD_COUNTERS_CLEAR_SHIFT 2
#define CRS_IEC_CMD_COUNTERS_CLEAR_MASK 0x00000004u
#define CRS_IEC_CMD_ERRLOG_POP_SHIFT    3
#define CRS_IEC_CMD_ERRLOG_POP_MASK     0x00000008u

#define CRS_IEC_STATUS                  0x014u
#define CRS_IEC_STATUS_ACCESS           CRS_IEC_ACCESS_RO
#define CRS_IEC_STATUS_INIT_DONE_SHIFT  0
#define CRS_IEC_STATUS_INIT_DONE_MASK   0x00000001u
#define CRS_IEC_STATUS_COMMIT_PENDING_SHIFT 1
#define CRS_IEC_STATUS_COMMIT_PENDING_MASK 0x00000002u
#define CRS_IEC_STATUS_SLOT_BUSY_SHIFT  2
#define CRS_IEC_STATUS_SLOT_BUSY_MASK   0x0000000Cu
#define CRS_IEC_STATUS_READOUT_ACTIVE_SHIFT 4
#define CRS_IEC_STATUS_READOUT_ACTIVE_MASK 0x00000010u
#define CRS_IEC_STATUS_GENERATION_SHIFT 8
#define CRS_IEC_STATUS_GENERATION_MASK  0x0000FF00u

#define CRS_IEC_SCRUB_INTERVAL          0x018u
#define CRS_IEC_SCRUB_INTERVAL_ACCESS   CRS_IEC_ACCESS_RW
#define CRS_IEC_SCRUB_INTERVAL_RESET    0x00000100u
#define CRS_IEC_SCRUB_INTERVAL_CYCLES_SHIFT 0
#define CRS_IEC_SCRUB_INTERVAL_CYCLES_MASK 0x0000FFFFu

/* interrupt */
#define CRS_IEC_IRQ_STATUS              0x020u
#define CRS_IEC_IRQ_STATUS_ACCESS       CRS_IEC_ACCESS_RW1C
#define CRS_IEC_IRQ_STATUS_RESET        0x00000000u
#define CRS_IEC_IRQ_ENABLE              0x024u
#define CRS_IEC_IRQ_ENABLE_ACCESS       CRS_IEC_ACCESS_RW
#define CRS_IEC_IRQ_ENABLE_RESET        0x00000000u

#define CRS_IEC_IRQ_RECORD              0
#define CRS_IEC_IRQ_DROP                1
#define CRS_IEC_IRQ_DESC_ERR            2
#define CRS_IEC_IRQ_PAYLOAD_ERR         3
#define CRS_IEC_IRQ_UE                  4
#define CRS_IEC_IRQ_BANK_BAD            5
#define CRS_IEC_IRQ_TIME_LATE           6
#define CRS_IEC_IRQ_WATCHDOG            7
#define CRS_IEC_IRQ_FRAME_ERR           8
#define CRS_IEC_IRQ_COMMIT_DONE         9
#define CRS_IEC_IRQ_COMMIT_REFUSED      10
#define CRS_IEC_IRQ_CE                  11
#define CRS_IEC_IRQ_TMR_FIX             12
#define CRS_IEC_IRQ_ERRLOG_OVERFLOW     13
#define CRS_IEC_IRQ_CAUSES              14
#define CRS_IEC_IRQ_ALL_MASK            0x00003FFFu

/* time */
#define CRS_IEC_TIME_LO                 0x030u
#define CRS_IEC_TIME_LO_ACCESS          CRS_IEC_ACCESS_RO
#define CRS_IEC_TIME_HI                 0x034u
#define CRS_IEC_TIME_HI_ACCESS          CRS_IEC_ACCESS_RO
#define CRS_IEC_TIME_HI_RESET           0x00000000u
#define CRS_IEC_TIME_HI_TIME_SHIFT      0
#define CRS_IEC_TIME_HI_TIME_MASK       0x0000FFFFu
#define CRS_IEC_TIME_LOAD_LO            0x038u
#define CRS_IEC_TIME_LOAD_LO_ACCESS     CRS_IEC_ACCESS_RW
#define CRS_IEC_TIME_LOAD_LO_RESET      0x00000000u
#define CRS_IEC_TIME_LOAD_HI            0x03Cu
#define CRS_IEC_TIME_LOAD_HI_ACCESS     CRS_IEC_ACCESS_RW
#define CRS_IEC_TIME_LOAD_HI_RESET      0x00000000u
#define CRS_IEC_TIME_LOAD_HI_TIME_SHIFT 0
#define CRS_IEC_TIME_LOAD_HI_TIME_MASK  0x0000FFFFu

/* configuration, written here and applied by COMMIT */
#define CRS_IEC_ACTIVE_OFFSET           0x100u

#define CRS_IEC_WINDOW                  0x040u
#define CRS_IEC_WINDOW_ACCESS           CRS_IEC_ACCESS_RW
#define CRS_IEC_WINDOW_RESET            0x01000400u
#define CRS_IEC_WINDOW_W_SHIFT          0
#define CRS_IEC_WINDOW_W_MASK           0x00000FFFu
#define CRS_IEC_WINDOW_P_SHIFT          16
#define CRS_IEC_WINDOW_P_MASK           0x07FF0000u
#define CRS_IEC_W_MIN                   256u
#define CRS_IEC_W_MAX                   2048u
#define CRS_IEC_W_STEP                  32u
#define CRS_IEC_P_MIN                   128u
#define CRS_IEC_P_MAX                   1024u

#define CRS_IEC_HOLDOFF                 0x044u
#define CRS_IEC_HOLDOFF_ACCESS          CRS_IEC_ACCESS_RW
#define CRS_IEC_HOLDOFF_RESET           0x00000400u
#define CRS_IEC_HOLDOFF_FRAMES_SHIFT    0
#define CRS_IEC_HOLDOFF_FRAMES_MASK     0x0000FFFFu

#define CRS_IEC_COINC                   0x048u
#define CRS_IEC_COINC_ACCESS            CRS_IEC_ACCESS_RW
#define CRS_IEC_COINC_RESET             0x00400002u
#define CRS_IEC_COINC_COUNT_SHIFT       0
#define CRS_IEC_COINC_COUNT_MASK        0x0000001Fu
#define CRS_IEC_COINC_WINDOW_SHIFT      16
#define CRS_IEC_COINC_WINDOW_MASK       0xFFFF0000u

#define CRS_IEC_FILTER                  0x04Cu
#define CRS_IEC_FILTER_ACCESS           CRS_IEC_ACCESS_RW
#define CRS_IEC_FILTER_RESET            0x00000C0Au
#define CRS_IEC_FILTER_HP_SHIFT_SHIFT   0
#define CRS_IEC_FILTER_HP_SHIFT_MASK    0x0000000Fu
#define CRS_IEC_FILTER_MS_SHIFT_SHIFT   8
#define CRS_IEC_FILTER_MS_SHIFT_MASK    0x00000F00u

#define CRS_IEC_MS_MIN                  0x050u
#define CRS_IEC_MS_MIN_ACCESS           CRS_IEC_ACCESS_RW
#define CRS_IEC_MS_MIN_RESET            0x00000100u

#define CRS_IEC_WATCHDOG                0x054u
#define CRS_IEC_WATCHDOG_ACCESS         CRS_IEC_ACCESS_RW
#define CRS_IEC_WATCHDOG_RESET          0x00004000u
#define CRS_IEC_WATCHDOG_CYCLES_SHIFT   0
#define CRS_IEC_WATCHDOG_CYCLES_MASK    0x00FFFFFFu

#define CRS_IEC_CLASSIFY                0x058u
#define CRS_IEC_CLASSIFY_ACCESS         CRS_IEC_ACCESS_RW
#define CRS_IEC_CLASSIFY_RESET          0x00000000u
#define CRS_IEC_CLASSIFY_BANK_SEL_SHIFT 0
#define CRS_IEC_CLASSIFY_BANK_SEL_MASK  0x00000001u
#define CRS_IEC_CLASSIFY_LOWCONF_SHIFT  8
#define CRS_IEC_CLASSIFY_LOWCONF_MASK   0xFFFFFF00u

#define CRS_IEC_GAIN(i)                 (0x060u + 4u * (i))
#define CRS_IEC_GAIN_COUNT              8
#define CRS_IEC_GAIN_ACCESS             CRS_IEC_ACCESS_RW
#define CRS_IEC_GAIN_RESET              0x04000400u
#define CRS_IEC_GAIN_EVEN_SHIFT         0
#define CRS_IEC_GAIN_EVEN_MASK          0x00000FFFu
#define CRS_IEC_GAIN_ODD_SHIFT          16
#define CRS_IEC_GAIN_ODD_MASK           0x0FFF0000u
#define CRS_IEC_GAIN_ONE                1024u

#define CRS_IEC_THRESH(i)               (0x080u + 4u * (i))
#define CRS_IEC_THRESH_COUNT            4
#define CRS_IEC_THRESH_ACCESS           CRS_IEC_ACCESS_RW
#define CRS_IEC_THRESH_RESET            0x50505050u
#define CRS_IEC_THRESH_CHANNEL_SHIFT(j) (8 * (j))
#define CRS_IEC_THRESH_CHANNEL_MASK(j)  (0xFFu << (8 * (j)))
#define CRS_IEC_THRESH_ONE              16u

/* rings */
#define CRS_IEC_DESC_BASE               0x0A0u
#define CRS_IEC_DESC_BASE_ACCESS        CRS_IEC_ACCESS_RW
#define CRS_IEC_DESC_BASE_RESET         0x00000000u
#define CRS_IEC_DESC_BASE_ADDR_MASK     0xFFFFFF00u

#define CRS_IEC_DESC_COUNT              0x0A4u
#define CRS_IEC_DESC_COUNT_ACCESS       CRS_IEC_ACCESS_RW
#define CRS_IEC_DESC_COUNT_RESET        0x00000004u
#define CRS_IEC_DESC_COUNT_LOG2_SHIFT   0
#define CRS_IEC_DESC_COUNT_LOG2_MASK    0x0000000Fu

#define CRS_IEC_DESC_PROD               0x0A8u
#define CRS_IEC_DESC_PROD_ACCESS        CRS_IEC_ACCESS_RO
#define CRS_IEC_DESC_PROD_RESET         0x00000000u
#define CRS_IEC_DESC_PROD_INDEX_MASK    0x0000FFFFu

#define CRS_IEC_DESC_CONS               0x0ACu
#define CRS_IEC_DESC_CONS_ACCESS        CRS_IEC_ACCESS_RW
#define CRS_IEC_DESC_CONS_RESET         0x00000000u
#define CRS_IEC_DESC_CONS_INDEX_MASK    0x0000FFFFu

#define CRS_IEC_PAY_BASE                0x0B0u
#define CRS_IEC_PAY_BASE_ACCESS         CRS_IEC_ACCESS_RW
#define CRS_IEC_PAY_BASE_RESET          0x00000000u
#define CRS_IEC_PAY_BASE_ADDR_MASK      0xFFFFF000u

#define CRS_IEC_PAY_PAGES               0x0B4u
#define CRS_IEC_PAY_PAGES_ACCESS        CRS_IEC_ACCESS_RW
#define CRS_IEC_PAY_PAGES_RESET         0x00000001u
#define CRS_IEC_PAY_PAGES_COUNT_MASK    0x0000FFFFu
#define CRS_IEC_PAY_PAGE_BYTES          4096u

#define CRS_IEC_PAY_PROD                0x0B8u
#define CRS_IEC_PAY_PROD_ACCESS         CRS_IEC_ACCESS_RO
#define CRS_IEC_PAY_PROD_RESET          0x00000000u

#define CRS_IEC_PAY_CONS                0x0BCu
#define CRS_IEC_PAY_CONS_ACCESS         CRS_IEC_ACCESS_RW
#define CRS_IEC_PAY_CONS_RESET          0x00000000u
#define CRS_IEC_PAY_CONS_BYTES_MASK     0xFFFFFFF8u

#define CRS_IEC_DESC_BYTES              256u

/* counters, 32 bits, wrapping, cleared by CMD.COUNTERS_CLEAR */
#define CRS_IEC_COUNTER(n)              (0x0C0u + 4u * (n))
#define CRS_IEC_COUNTER_ACCESS          CRS_IEC_ACCESS_RO
#define CRS_IEC_COUNTER_RESET           0x00000000u
#define CRS_IEC_COUNTERS                15
#define CRS_IEC_TRIGGERS                0x0C0u
#define CRS_IEC_RECORDS                 0x0C4u
#define CRS_IEC_DROPS                   0x0C8u
#define CRS_IEC_DROP_SLOT               0x0CCu
#define CRS_IEC_DROP_DESC               0x0D0u
#define CRS_IEC_DROP_DESC_ERR           0x0D4u
#define CRS_IEC_RETRIGGERS              0x0D8u
#define CRS_IEC_FRAME_ERRORS            0x0DCu
#define CRS_IEC_WATCHDOG_COUNT          0x0E0u
#define CRS_IEC_CE_COUNT                0x0E4u
#define CRS_IEC_UE_COUNT                0x0E8u
#define CRS_IEC_TMR_FIX                 0x0ECu
#define CRS_IEC_TRUNCATED               0x0F0u
#define CRS_IEC_PAYLOAD_ERR             0x0F4u
#define CRS_IEC_CAND_EXPIRED            0x0F8u

/* error log */
#define CRS_IEC_ERRLOG_STATUS           0x100u
#define CRS_IEC_ERRLOG_STATUS_ACCESS    CRS_IEC_ACCESS_RO
#define CRS_IEC_ERRLOG_STATUS_RESET     0x00000000u
#define CRS_IEC_ERRLOG_STATUS_ENTRIES_SHIFT 0
#define CRS_IEC_ERRLOG_STATUS_ENTRIES_MASK 0x0000001Fu
#define CRS_IEC_ERRLOG_STATUS_OVERFLOW_SHIFT 8
#define CRS_IEC_ERRLOG_STATUS_OVERFLOW_MASK 0x00000100u
#define CRS_IEC_ERRLOG_DEPTH            16u

#define CRS_IEC_ERRLOG_ENTRY            0x104u
#define CRS_IEC_ERRLOG_ENTRY_ACCESS     CRS_IEC_ACCESS_RO
#define CRS_IEC_ERRLOG_ENTRY_RESET      0x00000000u
#define CRS_IEC_ERRLOG_ENTRY_ADDR_SHIFT 0
#define CRS_IEC_ERRLOG_ENTRY_ADDR_MASK  0x0000FFFFu
#define CRS_IEC_ERRLOG_ENTRY_MEM_SHIFT  16
#define CRS_IEC_ERRLOG_ENTRY_MEM_MASK   0x003F0000u
#define CRS_IEC_ERRLOG_ENTRY_UE_SHIFT   30
#define CRS_IEC_ERRLOG_ENTRY_UE_MASK    0x40000000u
#define CRS_IEC_ERRLOG_ENTRY_VALID_SHIFT 31
#define CRS_IEC_ERRLOG_ENTRY_VALID_MASK 0x80000000u

/* memory identifiers in the error log */
#define CRS_IEC_MEM_RING(n)             (0u + (n))
#define CRS_IEC_MEM_BANK0(n)            (8u + (n))
#define CRS_IEC_MEM_BANK1(n)            (12u + (n))
#define CRS_IEC_MEM_FE_FILTER           16u
#define CRS_IEC_MEM_FE_MS               17u
#define CRS_IEC_MEM_THRESHOLD           18u
#define CRS_IEC_MEM_DWT53               19u
#define CRS_IEC_MEM_DWT97               24u
#define CRS_IEC_MEM_RICE                30u
#define CRS_IEC_MEM_PAY_FIFO            31u
#define CRS_IEC_MEM_DESC_BUF            33u
#define CRS_IEC_MEM_ROOT0               35u
#define CRS_IEC_MEM_ROOT1               36u
#define CRS_IEC_MEM_FEATURE_VEC         37u
#define CRS_IEC_MEM_FEATURE_STATE       38u
#define CRS_IEC_MEM_ENERGY              40u
#define CRS_IEC_MEM_ERRLOG              46u
#define CRS_IEC_MEM_STG_RING_WRITE      48u
#define CRS_IEC_MEM_STG_READOUT         49u
#define CRS_IEC_MEM_STG_DWT53           50u
#define CRS_IEC_MEM_STG_RICE_FLAGS      51u
#define CRS_IEC_MEM_STG_RICE_PACK       52u
#define CRS_IEC_MEM_STG_RECORD          53u
#define CRS_IEC_MEM_STG_DWT97_FLAGS     54u
#define CRS_IEC_MEM_STG_ENERGY_FLAGS    55u
#define CRS_IEC_MEM_FEATURE_TIMEOUT     56u
#define CRS_IEC_MEM_READOUT_GUARD       57u
#define CRS_IEC_MEM_DWT97_LEVELS        58u
#define CRS_IEC_MEM_RICE_GUARD          59u
#define CRS_IEC_MEM_CTL_TRIGGER         23u
#define CRS_IEC_MEM_CTL_CAPTURE         39u
#define CRS_IEC_MEM_CTL_LIFT            47u
#define CRS_IEC_MEM_GUARD               60u
#define CRS_IEC_MEM_CTL_FEATURE         61u
#define CRS_IEC_MEM_CTL_TREE            62u
#define CRS_IEC_MEM_CTL_PAYLOAD         63u

/* ERRLOG_ENTRY address of a CRS_IEC_MEM_READOUT_GUARD entry */
#define CRS_IEC_READOUT_GUARD_BOUND     0u
#define CRS_IEC_READOUT_GUARD_POSITION  1u
#define CRS_IEC_READOUT_GUARD_LATE      2u

/* ERRLOG_ENTRY address of a CRS_IEC_MEM_RICE_GUARD entry */
#define CRS_IEC_RICE_GUARD_ENDED        0u
#define CRS_IEC_RICE_GUARD_DROPPED      1u

/* record writer errors */
#define CRS_IEC_AXI_ERR_ADDR            0x110u
#define CRS_IEC_AXI_ERR_ADDR_ACCESS     CRS_IEC_ACCESS_RO
#define CRS_IEC_AXI_ERR_ADDR_RESET      0x00000000u
#define CRS_IEC_AXI_ERR_INFO            0x114u
#define CRS_IEC_AXI_ERR_INFO_ACCESS     CRS_IEC_ACCESS_RO
#define CRS_IEC_AXI_ERR_INFO_RESET      0x00000000u
#define CRS_IEC_AXI_ERR_INFO_BRESP_SHIFT 0
#define CRS_IEC_AXI_ERR_INFO_BRESP_MASK 0x00000003u
#define CRS_IEC_AXI_ERR_INFO_DESC_SHIFT 2
#define CRS_IEC_AXI_ERR_INFO_DESC_MASK  0x00000004u

/* tree banks */
#define CRS_IEC_BANKS                   2
#define CRS_IEC_BANK_STATE(b)           (0x1C0u + 16u * (b))
#define CRS_IEC_BANK_STATE_ACCESS       CRS_IEC_ACCESS_RO
#define CRS_IEC_BANK_STATE_RESET        0x00000000u
#define CRS_IEC_BANK_STATE_USE_SHIFT    0
#define CRS_IEC_BANK_STATE_USE_MASK     0x00000003u
#define CRS_IEC_BANK_STATE_BAD_SHIFT    8
#define CRS_IEC_BANK_STATE_BAD_MASK     0x00000100u
#define CRS_IEC_BANK_STATE_INIT_BUSY_SHIFT 9
#define CRS_IEC_BANK_STATE_INIT_BUSY_MASK 0x00000200u

#define CRS_IEC_BANK_ID(b)              (0x1C4u + 16u * (b))
#define CRS_IEC_BANK_ID_ACCESS          CRS_IEC_ACCESS_RW
#define CRS_IEC_BANK_ID_RESET           0x00000000u
#define CRS_IEC_BANK_ID_ID_MASK         0x0000FFFFu

#define CRS_IEC_BANK_SIZE(b)            (0x1C8u + 16u * (b))
#define CRS_IEC_BANK_SIZE_ACCESS        CRS_IEC_ACCESS_RW
#define CRS_IEC_BANK_SIZE_RESET         0x00000200u
#define CRS_IEC_BANK_SIZE_TREES_SHIFT   0
#define CRS_IEC_BANK_SIZE_TREES_MASK    0x0000007Fu
#define CRS_IEC_BANK_SIZE_CLASSES_SHIFT 8
#define CRS_IEC_BANK_SIZE_CLASSES_MASK  0x00000F00u
#define CRS_IEC_TREES_MAX               64u
#define CRS_IEC_CLASSES_MIN             2u
#define CRS_IEC_CLASSES_MAX             8u

#define CRS_IEC_ROOT(b, t)              (0x1000u + 0x100u * (b) + 4u * (t))
#define CRS_IEC_ROOT_ACCESS             CRS_IEC_ACCESS_RW
#define CRS_IEC_ROOT_RESET              0x00000000u
#define CRS_IEC_ROOT_NODE_MASK          0x00001FFFu

#define CRS_IEC_NODE_LO(b, n)           (0x20000u + 0x10000u * (b) + 8u * (n))
#define CRS_IEC_NODE_HI(b, n)           (0x20004u + 0x10000u * (b) + 8u * (n))
#define CRS_IEC_NODE_ACCESS             CRS_IEC_ACCESS_RW
#define CRS_IEC_NODE_RESET              0x00000000u
#define CRS_IEC_NODE_HI_MASK            0x00FFFFFFu
#define CRS_IEC_NODES                   8192u

/* node word, 56 bits */
#define CRS_IEC_NODE_LEAF_SHIFT         55
#define CRS_IEC_NODE_FEATURE_SHIFT      49
#define CRS_IEC_NODE_FEATURE_MASK       0x3Fu
#define CRS_IEC_NODE_THRESHOLD_SHIFT    33
#define CRS_IEC_NODE_THRESHOLD_MASK     0xFFFFu
#define CRS_IEC_NODE_LEFT_SHIFT         13
#define CRS_IEC_NODE_RIGHT_SHIFT        0
#define CRS_IEC_NODE_CHILD_MASK         0x1FFFu
#define CRS_IEC_NODE_CLASS_SHIFT        52
#define CRS_IEC_NODE_CLASS_MASK         0x7u
#define CRS_IEC_NODE_SCORE_SHIFT        0
#define CRS_IEC_NODE_SCORE_MASK         0xFFFFu

/* descriptor, 32 little-endian 64-bit words */
#define CRS_IEC_DESC_WORDS              32
#define CRS_IEC_DESC_MAGIC              0xC5u
#define CRS_IEC_DESC_W0_MAGIC_SHIFT     0
#define CRS_IEC_DESC_W0_MAGIC_MASK      0xFFull
#define CRS_IEC_DESC_W0_INSTANCE_SHIFT  8
#define CRS_IEC_DESC_W0_INSTANCE_MASK   0x3ull
#define CRS_IEC_DESC_W0_FLAGS_SHIFT     16
#define CRS_IEC_DESC_W0_FLAGS_MASK      0xFFFFull
#define CRS_IEC_DESC_W0_EVENT_SHIFT     32
#define CRS_IEC_DESC_W0_EVENT_MASK      0xFFFFFFFFull
#define CRS_IEC_DESC_W1_TIME_SHIFT      0
#define CRS_IEC_DESC_W1_TIME_MASK       0xFFFFFFFFFFFFull
#define CRS_IEC_DESC_W1_GENERATION_SHIFT 48
#define CRS_IEC_DESC_W1_GENERATION_MASK 0xFFull
#define CRS_IEC_DESC_W2_W_SHIFT         0
#define CRS_IEC_DESC_W2_W_MASK          0xFFFull
#define CRS_IEC_DESC_W2_PRETRIG_SHIFT   16
#define CRS_IEC_DESC_W2_PRETRIG_MASK    0x7FFull
#define CRS_IEC_DESC_W2_BANK_SHIFT      32
#define CRS_IEC_DESC_W2_BANK_MASK       0x1ull
#define CRS_IEC_DESC_W2_BANK_ID_SHIFT   48
#define CRS_IEC_DESC_W2_BANK_ID_MASK    0xFFFFull
#define CRS_IEC_DESC_W3_HIT_MASK_SHIFT  0
#define CRS_IEC_DESC_W3_HIT_MASK_MASK   0xFFFFull
#define CRS_IEC_DESC_W3_CLASS_SHIFT     16
#define CRS_IEC_DESC_W3_CLASS_MASK      0xFull
#define CRS_IEC_DESC_W3_MARGIN_SHIFT    24
#define CRS_IEC_DESC_W3_MARGIN_MASK     0xFFFFFFull
#define CRS_IEC_DESC_W4_PAY_START_SHIFT 0
#define CRS_IEC_DESC_W4_PAY_START_MASK  0xFFFFFFFFull
#define CRS_IEC_DESC_W4_PAY_BYTES_SHIFT 32
#define CRS_IEC_DESC_W4_PAY_BYTES_MASK  0xFFFFFFFFull
#define CRS_IEC_DESC_W5_COEFS_SHIFT     0
#define CRS_IEC_DESC_W5_COEFS_MASK      0xFFFFFFFFull
#define CRS_IEC_DESC_SCORE_WORD(c)      (6 + (c) / 2)
#define CRS_IEC_DESC_SCORE_SHIFT(c)     (32 * ((c) % 2))
#define CRS_IEC_DESC_SCORE_BITS         24
#define CRS_IEC_DESC_FEATURE_WORD(f)    (10 + (f) / 4)
#define CRS_IEC_DESC_FEATURE_SHIFT(f)   (16 * ((f) % 4))
#define CRS_IEC_CLASS_NONE              15u

/* descriptor flags, word 0 bit 16 + n */
#define CRS_IEC_FLAG_TRUNCATED          0
#define CRS_IEC_FLAG_PAYLOAD_ERR        1
#define CRS_IEC_FLAG_WINDOW_UE          2
#define CRS_IEC_FLAG_UNCLASSIFIED       3
#define CRS_IEC_FLAG_MALFORMED          4
#define CRS_IEC_FLAG_NO_BANK            5
#define CRS_IEC_FLAG_BANK_UE            6
#define CRS_IEC_FLAG_LOW_CONF           7
#define CRS_IEC_FLAG_RETRIGGER          8
#define CRS_IEC_FLAG_PRETRIG_SHORT      9
#define CRS_IEC_FLAG_TIME_LATE          10
#define CRS_IEC_FLAG_FRAME_ERR          11
#define CRS_IEC_FLAG_FE_UE              12
#define CRS_IEC_FLAG_WATCHDOG           13
#define CRS_IEC_FLAG_ABORTED            14

/* feature vector */
#define CRS_IEC_FEATURES                64
#define CRS_IEC_FV_PEAK(c)              (0 + (c))
#define CRS_IEC_FV_ARRIVAL(c)           (16 + (c))
#define CRS_IEC_FV_ORDER(i)             (32 + (i))
#define CRS_IEC_FV_SPREAD               36
#define CRS_IEC_FV_HITS                 37
#define CRS_IEC_FV_CLIPS                38
#define CRS_IEC_FV_RISE                 39
#define CRS_IEC_FV_DURATION(c)          (40 + (c))
#define CRS_IEC_FV_BAND_RATIO(b)        (56 + (b))
#define CRS_IEC_FV_LOG_TOTAL            62
#define CRS_IEC_FV_PEAK_CHANNEL         63

#endif
