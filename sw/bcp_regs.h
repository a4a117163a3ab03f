#ifndef BCP_REGS_H
#define BCP_REGS_H

/* register offsets */
#define BCP_REG_ID                     0x000u
#define BCP_REG_RUN                    0x004u
#define BCP_REG_CONFIG                 0x008u
#define BCP_REG_STATUS                 0x00Cu
#define BCP_REG_IRQ_STATUS             0x010u
#define BCP_REG_IRQ_EN                 0x014u
#define BCP_REG_MODULE_EN              0x018u
#define BCP_REG_LINK_TIMEOUT           0x01Cu
#define BCP_REG_COINC_WIN              0x020u
#define BCP_REG_DELAY_OFS              0x024u
#define BCP_REG_POLICY                 0x028u
#define BCP_REG_MIN_MOD_SEP            0x02Cu
#define BCP_REG_E_LO                   0x030u
#define BCP_REG_E_HI                   0x034u
#define BCP_REG_CAL_ADDR               0x038u
#define BCP_REG_CAL_DATA               0x03Cu
#define BCP_REG_HIST_BASE              0x040u
#define BCP_REG_RADIAL_BINS            0x044u
#define BCP_REG_TOF_BINS               0x048u
#define BCP_REG_TOF_BIN_W              0x04Cu
#define BCP_REG_NUM_PLANES             0x050u
#define BCP_REG_LUT_ADDR               0x054u
#define BCP_REG_LUT_DATA               0x058u
#define BCP_REG_LIST_BASE              0x060u
#define BCP_REG_LIST_SIZE              0x064u
#define BCP_REG_LIST_TAIL              0x068u
#define BCP_REG_LIST_HEAD              0x06Cu
#define BCP_REG_LIST_IRQ_LEVEL         0x070u
#define BCP_REG_TIMEOUT_STATUS         0x080u
#define BCP_REG_LINK_ERROR_STATUS      0x084u
#define BCP_REG_DROP_STATUS            0x088u

/* counters */
#define BCP_REG_SINGLES_IN             0x100u
#define BCP_REG_ACCEPTED               0x104u
#define BCP_REG_REJECTED               0x108u
#define BCP_REG_DROPPED                0x10Cu
#define BCP_REG_SORTER_OVERFLOWS       0x110u
#define BCP_REG_PROMPTS                0x114u
#define BCP_REG_DELAYS                 0x118u
#define BCP_REG_PROMPT_MULTIPLES       0x11Cu
#define BCP_REG_DELAYED_MULTIPLES      0x120u
#define BCP_REG_PROMPT_TRUNCATED       0x124u
#define BCP_REG_DELAYED_TRUNCATED      0x128u
#define BCP_REG_DELAY_OVERFLOWS        0x12Cu
#define BCP_REG_OUT_OF_RANGE           0x130u
#define BCP_REG_SATURATED              0x134u
#define BCP_REG_LIST_LOST              0x138u
#define BCP_REG_BUS_ERRORS             0x13Cu

/* reset values */
#define BCP_ID_VALUE                   0x42435001u
#define BCP_RUN_RESET                  0x0u
#define BCP_CONFIG_RESET               0x1u
#define BCP_STATUS_RESET               0x0u
#define BCP_IRQ_STATUS_RESET           0x0u
#define BCP_IRQ_EN_RESET               0x0u
#define BCP_MODULE_EN_RESET            0x00FFFFFFu
#define BCP_LINK_TIMEOUT_RESET         100u
#define BCP_COINC_WIN_RESET            262u
#define BCP_DELAY_OFS_RESET            64u
#define BCP_POLICY_RESET               0u
#define BCP_MIN_MOD_SEP_RESET          6u
#define BCP_E_LO_RESET                 0u
#define BCP_E_HI_RESET                 4095u
#define BCP_CAL_ADDR_RESET             0u
#define BCP_HIST_BASE_RESET            0x0u
#define BCP_RADIAL_BINS_RESET          256u
#define BCP_TOF_BINS_RESET             8u
#define BCP_TOF_BIN_W_RESET            100u
#define BCP_NUM_PLANES_RESET           1u
#define BCP_LUT_ADDR_RESET             0u
#define BCP_LIST_BASE_RESET            0x0u
#define BCP_LIST_SIZE_RESET            4096u
#define BCP_LIST_TAIL_RESET            0x0u
#define BCP_LIST_HEAD_RESET            0x0u
#define BCP_LIST_IRQ_LEVEL_RESET       0u
#define BCP_TIMEOUT_STATUS_RESET       0x0u
#define BCP_LINK_ERROR_STATUS_RESET    0x0u
#define BCP_DROP_STATUS_RESET          0x0u
#define BCP_COUNTER_RESET              0u

/* RUN */
#define BCP_RUN_RUN_SHIFT              0u
#define BCP_RUN_RUN_MASK               0x1u

/* CONFIG */
#define BCP_CONFIG_LIST_EN_SHIFT       0u
#define BCP_CONFIG_LIST_EN_MASK        0x1u
#define BCP_CONFIG_HIST_EN_SHIFT       1u
#define BCP_CONFIG_HIST_EN_MASK        0x2u
#define BCP_CONFIG_DELAY_MODE_SHIFT    2u
#define BCP_CONFIG_DELAY_MODE_MASK     0x4u

/* STATUS */
#define BCP_STATUS_STATE_SHIFT         0u
#define BCP_STATUS_STATE_MASK          0x3u
#define BCP_STATUS_DONE_SHIFT          2u
#define BCP_STATUS_DONE_MASK           0x4u
#define BCP_STATUS_BUS_ERROR_SHIFT     3u
#define BCP_STATUS_BUS_ERROR_MASK      0x8u

/* IRQ_STATUS and IRQ_EN */
#define BCP_IRQ_DONE_SHIFT             0u
#define BCP_IRQ_DONE_MASK              0x01u
#define BCP_IRQ_LIST_LEVEL_SHIFT       1u
#define BCP_IRQ_LIST_LEVEL_MASK        0x02u
#define BCP_IRQ_LIST_LOSS_SHIFT        2u
#define BCP_IRQ_LIST_LOSS_MASK         0x04u
#define BCP_IRQ_LINK_SHIFT             3u
#define BCP_IRQ_LINK_MASK              0x08u
#define BCP_IRQ_DROP_SHIFT             4u
#define BCP_IRQ_DROP_MASK              0x10u
#define BCP_IRQ_BUS_ERROR_SHIFT        5u
#define BCP_IRQ_BUS_ERROR_MASK         0x20u
#define BCP_IRQ_ALL_MASK               0x3Fu

/* MODULE_EN, TIMEOUT_STATUS, LINK_ERROR_STATUS and DROP_STATUS, bit i for module i */
#define BCP_NUM_MODULES                24u
#define BCP_MODULE_MASK                0x00FFFFFFu

/*
 * Table windows. CAL_DATA and LUT_DATA reach the entry at CAL_ADDR and
 * LUT_ADDR, which advance by one after every access and wrap to 0, so a
 * table is loaded by writing its address once and then every entry in turn.
 * The tables are accessible in IDLE only and must be loaded after a reset.
 */
#define BCP_CAL_ENTRIES                6144u
#define BCP_LUT_ENTRIES                256u

/* CAL_DATA, entry g = module * 256 + crystal, offset signed in LSB */
#define BCP_CAL_DATA_GAIN_SHIFT        0u
#define BCP_CAL_DATA_GAIN_MASK         0x0000FFFFu
#define BCP_CAL_DATA_OFFSET_SHIFT      16u
#define BCP_CAL_DATA_OFFSET_MASK       0x03FF0000u
#define BCP_CAL_DATA_MASK              0x03FFFFFFu
#define BCP_CAL_GAIN_ONE               0x4000u

/* LUT_DATA, entry ring(first) * 16 + ring(second) */
#define BCP_LUT_DATA_PLANE_SHIFT       0u
#define BCP_LUT_DATA_PLANE_MASK        0x0FFu
#define BCP_LUT_DATA_VALID_SHIFT       8u
#define BCP_LUT_DATA_VALID_MASK        0x100u
#define BCP_LUT_DATA_MASK              0x1FFu

/* write ranges, inclusive; a value outside gets PSLVERR */
#define BCP_LINK_TIMEOUT_MIN           0u
#define BCP_LINK_TIMEOUT_MAX           120u
#define BCP_COINC_WIN_MIN              1u
#define BCP_COINC_WIN_MAX              1048u
#define BCP_DELAY_OFS_MIN              2u
#define BCP_DELAY_OFS_MAX              128u
#define BCP_POLICY_MIN                 0u
#define BCP_POLICY_MAX                 2u
#define BCP_MIN_MOD_SEP_MIN            0u
#define BCP_MIN_MOD_SEP_MAX            12u
#define BCP_ENERGY_MIN                 0u
#define BCP_ENERGY_MAX                 4095u
#define BCP_CAL_ADDR_MIN               0u
#define BCP_CAL_ADDR_MAX               6143u
#define BCP_RADIAL_BINS_MIN            1u
#define BCP_RADIAL_BINS_MAX            384u
#define BCP_TOF_BINS_MIN               1u
#define BCP_TOF_BINS_MAX               16u
#define BCP_TOF_BIN_W_MIN              1u
#define BCP_TOF_BIN_W_MAX              4095u
#define BCP_NUM_PLANES_MIN             1u
#define BCP_NUM_PLANES_MAX             256u
#define BCP_LUT_ADDR_MIN               0u
#define BCP_LUT_ADDR_MAX               255u
#define BCP_LIST_SIZE_MIN              256u    /* and above LIST_TAIL */

/* LIST_BASE + LIST_SIZE may end at 2^32 but not beyond */

/* alignment in bytes */
#define BCP_HIST_BASE_ALIGN            8u
#define BCP_LIST_BASE_ALIGN            128u
#define BCP_LIST_SIZE_ALIGN            128u
#define BCP_LIST_TAIL_ALIGN            8u

/* list words, type in bits 63..61, bit 63 clear for an event */
#define BCP_WORD_TYPE_SHIFT            61u
#define BCP_WORD_TYPE_MASK             0x7u
#define BCP_WORD_TYPE_MARK             0x4u
#define BCP_WORD_TYPE_GATE             0x5u
#define BCP_WORD_TYPE_LOSS             0x6u
#define BCP_WORD_EVENT_SHIFT           63u
#define BCP_WORD_DELAYED_SHIFT         62u

/* event word, crystal A the lower global crystal, dt = t(B) - t(A) signed */
#define BCP_EVENT_XTAL_A_SHIFT         49u
#define BCP_EVENT_XTAL_B_SHIFT         36u
#define BCP_EVENT_XTAL_MASK            0x1FFFu
#define BCP_EVENT_DT_SHIFT             24u
#define BCP_EVENT_DT_MASK              0xFFFu
#define BCP_EVENT_ENERGY_A_SHIFT       12u
#define BCP_EVENT_ENERGY_B_SHIFT       0u
#define BCP_EVENT_ENERGY_MASK          0xFFFu

/* time mark and gate words, coarse time in bits 39..0 */
#define BCP_WORD_COARSE_MASK           0xFFFFFFFFFFull
#define BCP_GATE_INPUT_SHIFT           40u
#define BCP_GATE_INPUT_MASK            0x3u
#define BCP_GATE_LEVEL_SHIFT           42u

/* loss marker, words lost */
#define BCP_LOSS_COUNT_MASK            0xFFFFFFFFu

/* histogram words, bin b in bits 16 * (b % 4) + 15 .. 16 * (b % 4) */
#define BCP_HIST_BINS_PER_WORD         4u
#define BCP_HIST_BIN_BITS              16u
#define BCP_HIST_VIEWS                 192u

/* STATUS.STATE */
enum bcp_state {
    BCP_STATE_IDLE = 0,
    BCP_STATE_RUNNING = 1,
    BCP_STATE_DRAINING = 2
};

/* POLICY */
enum bcp_policy {
    BCP_POLICY_TAKE_ALL_GOODS = 0,
    BCP_POLICY_KILL_MULTIPLES = 1,
    BCP_POLICY_MAX_ENERGY = 2
};

/* CONFIG.DELAY_MODE */
enum bcp_delay_mode {
    BCP_DELAY_MODE_SUBTRACT = 0,
    BCP_DELAY_MODE_SEPARATE = 1
};

#endif
