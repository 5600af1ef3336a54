/* Register map of the Albufeira-PCU power control unit. */
#ifndef ALB_PCU_REGS_H
#define ALB_PCU_REGS_H

/* IDENTIFICATION */
#define ALB_ID                0x000u
#define ALB_VERSION           0x004u
#define ALB_INSTANCE          0x008u
#define ALB_ID_VALUE          0x414C4250u
#define ALB_VERSION_VALUE     0x00010500u

/* CONTROL AND STATUS (act at once) */
#define ALB_CTRL              0x00Cu
#define ALB_CTRL_COMMIT_REQ   (1u << 0)
#define ALB_CTRL_FREE_START   (1u << 1)
#define ALB_CTRL_HIST_FREEZE  (1u << 2)
#define ALB_CTRL_HIST_CLEAR   (1u << 3)
#define ALB_CTRL_HINT_FREEZE  (1u << 4)
#define ALB_CTRL_HINT_CLEAR   (1u << 5)
#define ALB_CTRL_TRIM_FREEZE  (1u << 6)
#define ALB_CTRL_TRIM_CLEAR   (1u << 7)

#define ALB_STATUS            0x010u
#define ALB_IRQ_EN            0x014u
#define ALB_ST_CFG_ERR        (1u << 0)
#define ALB_ST_PARITY_ERR     (1u << 1)
#define ALB_ST_CRC_ERR        (1u << 2)
#define ALB_ST_LOCK_TMO       (1u << 3)
#define ALB_ST_EVT_OVF        (1u << 5)
#define ALB_ST_HIST_OVF       (1u << 6)
#define ALB_ST_TEL_DROP       (1u << 7)
#define ALB_ST_RESYNC         (1u << 8)
#define ALB_ST_THERM_LOST     (1u << 9)
#define ALB_ST_EMERG          (1u << 10)
#define ALB_ST_PATCH_SWITCH   (1u << 11)
#define ALB_ST_DROOP          (1u << 12)
#define ALB_ST_LINK_ERR       (1u << 13)
#define ALB_ST_HINT_OVF       (1u << 14)
#define ALB_ST_HINT_CLIP      (1u << 15)
#define ALB_ST_LIMIT_SHIFT    16u
#define ALB_ST_LIMIT_MASK     (0xFFu << 16)
#define ALB_ST_TRIM_OVF       (1u << 24)
#define ALB_ST_TRIM_BACKOFF   (1u << 25)
#define ALB_ST_VISIT_ECC      (1u << 26)
#define ALB_ST_AUTH_FAIL      (1u << 27)

#define ALB_LIVE              0x018u
#define ALB_LIVE_CMD_SHIFT        0u
#define ALB_LIVE_REASON_SHIFT     4u
#define ALB_LIVE_SETTLED_SHIFT    8u
#define ALB_LIVE_DROOP_SHIFT      12u
#define ALB_LIVE_IN_FLIGHT        (1u << 14)
#define ALB_LIVE_FALLBACK         (1u << 15)
#define ALB_LIVE_ALIGNED          (1u << 16)
#define ALB_LIVE_CAP_CEIL_SHIFT   20u
#define ALB_LIVE_LIMIT_SHIFT      24u

#define ALB_TEMP              0x01Cu
#define ALB_PERIOD            0x020u
#define ALB_PERIOD_ACT        0x024u
#define ALB_BUDGET_ACT        0x028u
#define ALB_POWER_1US         0x02Cu
#define ALB_POWER_10US        0x030u
#define ALB_POWER_100US       0x034u
#define ALB_POWER_1MS         0x038u
#define ALB_UTIL              0x03Cu
#define ALB_TEL_DROPS         0x040u
#define ALB_BUDGET_EFF        0x044u
#define ALB_LEASE_W           0x048u
#define ALB_LEASE_E           0x04Cu
#define ALB_LEASE_IN_MASK     0xFFFFu
#define ALB_LEASE_OUT_SHIFT   16u
#define ALB_LINK_DROPS        0x050u
#define ALB_LINK_DROPS_E_SHIFT 16u
#define ALB_HINT_STATUS       0x054u
#define ALB_HINT_AL_MASK      0x1FFu
#define ALB_HINT_DUTY_SHIFT   16u
#define ALB_POWER_BOX         0x058u /* P100B, the 100 us boxcar, [19:0] */
#define ALB_POWER_BOX_RESET   0x00000000u
#define ALB_CAP_STATE         0x05Cu
#define ALB_CAP_STATE_RESET   0x0000000Fu
#define ALB_CAP_STATE_LO_MASK     0xFu
#define ALB_CAP_STATE_LO_SHIFT    0u
#define ALB_CAP_STATE_N_MASK      (0xFu << 4)
#define ALB_CAP_STATE_N_SHIFT     4u
#define ALB_CAP_STATE_J_MASK      (0xFu << 8)
#define ALB_CAP_STATE_J_SHIFT     8u
#define ALB_CAP_STATE_VALID       (1u << 12)
#define ALB_TRIM_REQ_LO       0x060u /* t_n in bits 4n+3:4n, n = 0 to 7 */
#define ALB_TRIM_REQ_HI       0x064u /* t_n in bits 4(n-8)+3:4(n-8), n = 8 to 15 */
#define ALB_TRIM_FORCE_LO     0x068u /* f_n, n = 0 to 7 */
#define ALB_TRIM_FORCE_HI     0x06Cu /* f_n, n = 8 to 15 */
#define ALB_TRIM_STATUS       0x070u
#define ALB_TRIM_HOLDOFF_LEFT_MASK 0xFFu
#define ALB_CAP_CORR          0x074u /* I, two's complement mW with 8 fraction bits */
#define ALB_TRIM_OF(word, n)  (((word) >> (4u * ((unsigned)(n) & 7u))) & 0xFu)

/* SHADOWED CONFIGURATION (committed at a period boundary) */
#define ALB_POLICY_CFG        0x080u
#define ALB_QOS_FLOOR         0x084u
#define ALB_CAP_CFG           0x088u
#define ALB_CAP_CFG_RESET     0x00000081u
#define ALB_CAP_EN            (1u << 0)
#define ALB_CAP_ESHIFT_MASK   (0xFu << 4)
#define ALB_CAP_ESHIFT_SHIFT  4u
#define ALB_CAP_GAIN          0x08Cu
#define ALB_CAP_GAIN_RESET    0x66662000u
#define ALB_CAP_KP_MASK       0xFFFFu
#define ALB_CAP_KI_SHIFT      16u
#define ALB_THERM_TEMP        0x090u
#define ALB_THERM_CFG         0x094u
#define ALB_ILIM_CFG          0x098u
#define ALB_PEAK_CFG          0x09Cu
#define ALB_LIMIT_CFG         0x0A0u
#define ALB_DVFS_CFG          0x0A4u
#define ALB_DVFS_LOCK         0x0A8u
#define ALB_EST_K             0x0ACu
#define ALB_EST_K_RESET       0x00013963u
#define ALB_EST_K_P10_SHIFT   0u
#define ALB_EST_K_P100_SHIFT  4u
#define ALB_EST_K_P1MS_SHIFT  8u
#define ALB_EST_K_UTIL_SHIFT  12u
#define ALB_EST_K_ACT_SHIFT   16u
#define ALB_EST_K_MASK        0xFu /* each shift field */
#define ALB_DROOP_REL         0x0B0u
#define ALB_BORROW_CFG        0x0B4u
#define ALB_BORROW_EN         (1u << 0)
#define ALB_LEND_EN           (1u << 1)
#define ALB_BORROW_WEST_EN    (1u << 2)
#define ALB_BORROW_EAST_EN    (1u << 3)
#define ALB_BORROW_REQ        0x0B8u
#define ALB_BORROW_HYST_SHIFT 16u
#define ALB_LEND_CFG          0x0BCu
#define ALB_LEND_MAX_SHIFT    16u
#define ALB_HINT_CFG          0x0E0u
#define ALB_HINT_EN           (1u << 0)
#define ALB_HINT_STEP_MIN_SHIFT 4u
#define ALB_HINT_PSTATE_MIN_SHIFT 8u
#define ALB_HINT_PRE_SHIFT    12u
#define ALB_HINT_HOLD_SHIFT   16u /* HOLD - 1 */
#define ALB_HINT_DUTY         0x0E4u
#define ALB_TRIM_CFG          0x0E8u
#define ALB_TRIM_EN           (1u << 0)
#define ALB_TRIM_MASK_SHIFT   4u
#define ALB_TRIM_MAX_SHIFT    8u
#define ALB_TRIM_BACKOFF_SHIFT 12u
#define ALB_TRIM_VID_MIN_SHIFT 16u
#define ALB_TRIM_CLEAN_SHIFT  24u
#define ALB_TRIM_CFG_RESET    0x32642FF0u
#define ALB_TRIM_CFG2         0x0ECu
#define ALB_TRIM_BLANK_SHIFT  0u
#define ALB_TRIM_UP_HYST_SHIFT 4u
#define ALB_TRIM_TEMP_BAND_SHIFT 12u
#define ALB_TRIM_HOLDOFF_SHIFT 24u
#define ALB_TRIM_CFG2_RESET   0x640A0022u
#define ALB_TRIM_TARGET       0x0F0u
#define ALB_TRIM_TARGET_SHIFT(s) (8u * (unsigned)(s))
#define ALB_TRIM_TARGET_RESET 0x1A1A1A1Au
#define ALB_PRED_CFG          0x0F4u
#define ALB_PRED_CFG_RESET    0x0000BB80u
#define ALB_PRED_ACT_INIT_MASK 0x00FFFFFFu
#define ALB_PRED_ACT_INIT_SHIFT 0u
#define ALB_DROOP_TH(s)       (0x0C0u + 4u * (unsigned)(s))
#define ALB_DROOP_GTH(s)      (0x0D0u + 4u * (unsigned)(s))
#define ALB_PST_A(n)          (0x100u + 8u * (unsigned)(n))
#define ALB_PST_B(n)          (0x104u + 8u * (unsigned)(n))
#define ALB_EST_W(j)          (0x180u + 4u * (unsigned)(j))
#define ALB_LEAK(seg)         (0x1C0u + 4u * (unsigned)(seg))
#define ALB_UTIL_EDGE(j)      (0x200u + 4u * (unsigned)(j))
#define ALB_UTIL_HYST         0x21Cu
#define ALB_TEMP_EDGE(j)      (0x220u + 4u * (unsigned)(j))
#define ALB_TEMP_HYST         0x23Cu
#define ALB_HEAD_EDGE(j)      (0x240u + 4u * (unsigned)(j))
#define ALB_HEAD_HYST         0x24Cu
#define ALB_EST_EWMA0         0x250u
#define ALB_EST_EWMA0_RESET   0xA306C2E5u
#define ALB_EST_EWMA1         0x254u
#define ALB_EST_EWMA1_RESET   0xC2E58302u
#define ALB_EST_M_MASK        0xFFFFu /* each coefficient field */
#define ALB_EST_M_P10_SHIFT   0u  /* EST_EWMA0 */
#define ALB_EST_M_P100_SHIFT  16u /* EST_EWMA0 */
#define ALB_EST_M_P1MS_SHIFT  0u  /* EST_EWMA1 */
#define ALB_EST_M_UTIL_SHIFT  16u /* EST_EWMA1 */
#define ALB_TRIM_RSQ(n)       (0x280u + 4u * (unsigned)(n)) /* n = 2 to 15, [19:0] */
#define ALB_TRIM_LR(n)        (0x2C0u + 4u * (unsigned)(n)) /* n = 2 to 15, [15:0] UQ1.15 */

/* POLICY PATCH TABLE */
#define ALB_PATCH_CTRL        0x300u
#define ALB_PATCH_ARM         (1u << 0)
#define ALB_PATCH_REVERT      (1u << 1)
#define ALB_PATCH_CANCEL      (1u << 2)
#define ALB_PATCH_ADDR_RST    (1u << 3)
#define ALB_PATCH_STATUS      0x304u
#define ALB_PATCH_ST_STATE_MASK   0x3u
#define ALB_PATCH_ST_IDLE         0u
#define ALB_PATCH_ST_CHECK        1u
#define ALB_PATCH_ST_ARMED        2u
#define ALB_PATCH_ST_REVERT       3u
#define ALB_PATCH_ST_ACTIVE       (1u << 2)
#define ALB_PATCH_ST_BANK         (1u << 3)
#define ALB_PATCH_ST_FALLBACK     (1u << 4)
#define ALB_PATCH_ST_CHECK_OK     (1u << 5)
#define ALB_PATCH_ST_CHECK_FAIL   (1u << 6)
#define ALB_PATCH_ADDR        0x308u
#define ALB_PATCH_DATA        0x30Cu
#define ALB_PATCH_CRC         0x310u
#define ALB_PATCH_CRC_CALC    0x314u

/* PATCH AUTHENTICATION (AUTH_CTRL and AUTH_FLOOR take secure writes only) */
#define ALB_PATCH_VERSION     0x320u
#define ALB_AUTH_CTRL         0x324u
#define ALB_AUTH_LOCK         (1u << 0)
#define ALB_AUTH_FLOOR        0x328u
#define ALB_AUTH_STATUS       0x32Cu
#define ALB_AUTH_ST_REQUIRED  (1u << 0)
#define ALB_AUTH_ST_LOCK      (1u << 1)
#define ALB_AUTH_ST_KEY_VALID (1u << 2)
#define ALB_AUTH_ST_RUNNING   (1u << 3)
#define ALB_AUTH_ST_FLAG      (1u << 4)
#define ALB_AUTH_ST_RESULT_SHIFT  5u
#define ALB_AUTH_ST_RESULT_MASK   0x3u /* after the shift, as the two below */
#define ALB_AUTH_ST_REASON_SHIFT  8u
#define ALB_AUTH_ST_REASON_MASK   0x3u
#define ALB_AUTH_ST_FAILS_SHIFT   16u
#define ALB_AUTH_ST_FAILS_MASK    0xFFu
#define ALB_AUTH_RES_NONE     0u
#define ALB_AUTH_RES_PASS     1u
#define ALB_AUTH_RES_FAIL     2u
#define ALB_AUTH_RSN_NONE     0u
#define ALB_AUTH_RSN_TAG      1u
#define ALB_AUTH_RSN_VERSION  2u
#define ALB_AUTH_RSN_KEY      3u
#define ALB_PATCH_TAG(k)      (0x340u + 4u * (unsigned)(k)) /* k = 0 to 7, tag bytes 4k to 4k+3 */
#define ALB_PATCH_TAG_WORDS   8u
#define ALB_AUTH_HEADER_MAGIC 0x414C4254u /* header bytes 0 to 3, "ALBT" */
#define ALB_AUTH_HEADER_BYTES 64u

/* VISIT COUNTERS (VISIT_CFG is shadowed; the rest act at once) */
#define ALB_VISIT_CFG         0x0FCu
#define ALB_VISIT_EN          (1u << 0)
#define ALB_VISIT_CTRL        0x700u
#define ALB_VISIT_SWAP        (1u << 0)
#define ALB_VISIT_CLEAR       (1u << 1)
#define ALB_VISIT_STATUS      0x704u
#define ALB_VISIT_STATUS_RESET 0x00000001u
#define ALB_VISIT_ST_SWEEP    (1u << 0)
#define ALB_VISIT_ST_HELD_CLEAR (1u << 1)
#define ALB_VISIT_ST_EPOCH_READY (1u << 2)
#define ALB_VISIT_ST_SWAP_PEND (1u << 3)
#define ALB_VISIT_ST_LIVE_BANK (1u << 4)
#define ALB_VISIT_ST_REFUSED_SHIFT 16u
#define ALB_VISIT_ADDR        0x708u
#define ALB_VISIT_DATA        0x70Cu
#define ALB_VISIT_COUNTED     0x710u
#define ALB_VISIT_MISSED      0x714u
#define ALB_VISIT_FIRST_LO    0x718u
#define ALB_VISIT_FIRST_HI    0x71Cu
#define ALB_VISIT_LAST_LO     0x720u
#define ALB_VISIT_LAST_HI     0x724u
#define ALB_VISIT_TABLE       0x728u
#define ALB_VISIT_TABLE_START_MASK 0x7u /* PATCH_STATUS bits 4:2 */
#define ALB_VISIT_TABLE_CHANGES_SHIFT 16u
#define ALB_VISIT_CRC         0x72Cu
#define ALB_VISIT_ERRS        0x730u
#define ALB_VISIT_ERRS_DOUBLE_SHIFT 16u
#define ALB_VISIT_SAT         0x734u

/* PREDICTED POWER TABLE */
#define ALB_PRED(q)           (0x780u + 4u * ((unsigned)(q) & 15u)) /* PP[q], [19:0] */
#define ALB_VISIT_ENTRIES     4096u

/* EVENT LOG */
#define ALB_EVT_COUNT         0x400u
#define ALB_EVT_LO            0x404u
#define ALB_EVT_HI            0x408u

/* RESIDENCY HISTOGRAMS */
#define ALB_HIST_LO(bin)      (0x500u + 8u * (unsigned)(bin))
#define ALB_HIST_HI(bin)      (0x504u + 8u * (unsigned)(bin))
#define ALB_HIST_PSTATE(p)    (p)
#define ALB_HIST_DROOP(l)     (16u + (l))
#define ALB_HIST_THROTTLE(l)  (20u + (l))
#define ALB_HIST_OVF          (1u << 31)

/* ISSUE HINT COUNTERS */
#define ALB_HINT_CNT_LO(n)    (0x600u + 8u * (unsigned)(n))
#define ALB_HINT_CNT_HI(n)    (0x604u + 8u * (unsigned)(n))
#define ALB_HINT_CNT_OVF      (1u << 31)
#define ALB_HCNT_VALID        0u
#define ALB_HCNT_TAKEN        1u
#define ALB_HCNT_ABSORBED     2u
#define ALB_HCNT_LATE         3u
#define ALB_HCNT_GATED        4u
#define ALB_HCNT_PSTATE       5u
#define ALB_HCNT_STEP         6u
#define ALB_HCNT_CLIPPED      7u
#define ALB_HCNT_PRE_CYCLES   8u
#define ALB_HCNT_DROOP_PRE    9u
#define ALB_HCNT_DROOP_BARE   10u
#define ALB_N_HINT_CNT        11u

/* VMIN TRIM COUNTERS */
#define ALB_TRIM_CNT_LO(n)    (0x680u + 8u * (unsigned)(n))
#define ALB_TRIM_CNT_HI(n)    (0x684u + 8u * (unsigned)(n))
#define ALB_TRIM_CNT_OVF      (1u << 31)
#define ALB_TCNT_RISES        0u
#define ALB_TCNT_FALLS        1u
#define ALB_TCNT_BACKOFFS     2u
#define ALB_TCNT_CLEARS       3u
#define ALB_N_TRIM_CNT        4u

/* REASON CODES */
#define ALB_RSN_POLICY    0u
#define ALB_RSN_CAP       1u
#define ALB_RSN_FLOOR     2u
#define ALB_RSN_SAFE      3u
#define ALB_RSN_BOOT      4u
#define ALB_RSN_BRAKE     8u
#define ALB_RSN_TRIP      9u
#define ALB_RSN_DROOP     10u
#define ALB_RSN_ILIM      11u
#define ALB_RSN_THROTTLE  12u
#define ALB_RSN_PEAK      13u
#define ALB_RSN_VMAX      14u
#define ALB_RSN_STALE     15u

/* LIMIT BITS (tie priority: lowest bit first) */
#define ALB_LIM_BRAKE     0u
#define ALB_LIM_TRIP      1u
#define ALB_LIM_DROOP     2u
#define ALB_LIM_ILIM      3u
#define ALB_LIM_THROTTLE  4u
#define ALB_LIM_PEAK      5u
#define ALB_LIM_VMAX      6u
#define ALB_LIM_STALE     7u

/* EVENT CODES */
#define ALB_EVT_EPOCH         0x01u
#define ALB_EVT_OVERFLOW      0x02u
#define ALB_EVT_RESYNC        0x03u
#define ALB_EVT_CFG_COMMIT    0x04u
#define ALB_EVT_CFG_ERR       0x05u
#define ALB_EVT_DROOP         0x10u
#define ALB_EVT_LIMIT_ON      0x21u
#define ALB_EVT_PARITY        0x30u
#define ALB_EVT_CRC_FAIL      0x31u
#define ALB_EVT_PATCH_SWITCH  0x32u
#define ALB_EVT_PATCH_REVERT  0x33u
#define ALB_EVT_AUTH_FAIL     0x34u /* data: reason << 12 | PATCH_VERSION[11:0] */
#define ALB_EVT_DVFS_DONE     0x40u
#define ALB_EVT_LOCK_TMO      0x42u
#define ALB_EVT_REDIRECT      0x43u
#define ALB_EVT_TABLE_ADOPT   0x44u
#define ALB_EVT_TEL_DROP      0x50u
#define ALB_EVT_LEASE         0x60u
#define ALB_EVT_LINK_ERR      0x61u
#define ALB_EVT_HINT_CLIP     0x70u
#define ALB_EVT_TRIM_BACKOFF  0x80u /* data: state << 4 | droop level */
#define ALB_EVT_VISIT_ECC     0x90u /* data: bank << 12 | index */

/* LEASE EVENT DATA: lease flags after [3:0] and before [7:4] the change */
#define ALB_LEASE_W_IN        (1u << 0)
#define ALB_LEASE_W_OUT       (1u << 1)
#define ALB_LEASE_E_IN        (1u << 2)
#define ALB_LEASE_E_OUT       (1u << 3)

/* ISSUE HINT (issue_hint_t, 10 bits) */
#define ALB_HINT_VALID        (1u << 9)
#define ALB_HINT_LEAD_SHIFT   4u
#define ALB_HINT_LEAD_MASK    0x1Fu
#define ALB_HINT_STEP_MASK    0xFu

/* LINK MESSAGE (link_msg_t, 20 bits) */
#define ALB_LINK_VALID        (1u << 19)
#define ALB_LINK_GRANT        (1u << 18)
#define ALB_LINK_TAG_SHIFT    16u
#define ALB_LINK_AMOUNT_MASK  0xFFFFu

#endif
