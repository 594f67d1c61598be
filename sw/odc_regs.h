/* Otley-DC register map */

#ifndef ODC_REGS_H
#define ODC_REGS_H

/* Register byte offsets */
#define ODC_REG_ID               0x000u
#define ODC_REG_CTRL             0x004u
#define ODC_REG_IRQ_STATUS       0x008u
#define ODC_REG_IRQ_ENABLE       0x00Cu
#define ODC_REG_SYSTIME_LO       0x020u
#define ODC_REG_SYSTIME_HI       0x024u
#define ODC_REG_SYSTIME_FRAC     0x028u
#define ODC_REG_LOAD_LO          0x030u
#define ODC_REG_LOAD_HI          0x034u
#define ODC_REG_STEP_LO          0x038u
#define ODC_REG_STEP_HI          0x03Cu
#define ODC_REG_TRIM             0x040u
#define ODC_REG_DELAY            0x048u
#define ODC_REG_TIME_DIFF        0x04Cu
#define ODC_REG_OFFSET_LO        0x050u
#define ODC_REG_OFFSET_HI        0x054u
#define ODC_REG_DG_STATUS        0x058u
#define ODC_REG_DG_IGNORED       0x05Cu
#define ODC_REG_SERVO_STATUS     0x060u
#define ODC_REG_HOST_TRIM        0x064u
#define ODC_REG_SERVO_GAIN       0x068u
#define ODC_REG_TRIM_CLAMP       0x06Cu
#define ODC_REG_SLEW_ACQ         0x070u
#define ODC_REG_SLEW_TRACK       0x074u
#define ODC_REG_LOCK_THRESH      0x078u
#define ODC_REG_UNLOCK_THRESH    0x07Cu
#define ODC_REG_LOCK_COUNT       0x080u
#define ODC_REG_REF_TIMEOUT      0x084u
#define ODC_REG_FREERUN_INTERVAL 0x088u
#define ODC_REG_PHASE_ALARM      0x08Cu
#define ODC_REG_FREQ_ALARM       0x090u
#define ODC_REG_RX_ARM           0x100u
#define ODC_REG_RX_STATUS        0x104u
#define ODC_REG_RX0_LO           0x108u
#define ODC_REG_RX0_HI           0x10Cu
#define ODC_REG_RX1              0x110u
#define ODC_REG_RX2              0x114u
#define ODC_REG_RX3              0x118u
#define ODC_REG_RX_FRAC          0x11Cu
#define ODC_REG_LOOP1            0x120u
#define ODC_REG_LOOP2            0x124u
#define ODC_REG_LOOP3            0x128u
#define ODC_REG_FWD1             0x130u
#define ODC_REG_FWD2             0x134u
#define ODC_REG_FWD3             0x138u
#define ODC_REG_FWD_SPEED        0x13Cu
#define ODC_REG_RFWD1            0x140u
#define ODC_REG_RFWD2            0x144u
#define ODC_REG_RFWD3            0x148u
#define ODC_REG_RING             0x14Cu
#define ODC_REG_LINK             0x150u
#define ODC_REG_SYNC_CTRL        0x200u
#define ODC_REG_SYNC_CMD         0x204u
#define ODC_REG_SYNC_STATUS      0x208u
#define ODC_REG_SYNC0_START_LO   0x210u
#define ODC_REG_SYNC0_START_HI   0x214u
#define ODC_REG_SYNC0_CYCLE      0x218u
#define ODC_REG_SYNC0_WIDTH      0x21Cu
#define ODC_REG_SYNC1_SHIFT      0x220u
#define ODC_REG_SYNC1_DIV        0x224u
#define ODC_REG_SYNC0_NEXT_LO    0x228u
#define ODC_REG_SYNC0_NEXT_HI    0x22Cu
#define ODC_REG_SYNC1_NEXT_LO    0x230u
#define ODC_REG_SYNC1_NEXT_HI    0x234u
#define ODC_REG_LATCH_CTRL       0x300u
#define ODC_REG_LATCH_STATUS     0x304u
#define ODC_REG_LATCH0_RISE_LO   0x310u
#define ODC_REG_LATCH0_RISE_HI   0x314u
#define ODC_REG_LATCH0_FALL_LO   0x318u
#define ODC_REG_LATCH0_FALL_HI   0x31Cu
#define ODC_REG_LATCH1_RISE_LO   0x320u
#define ODC_REG_LATCH1_RISE_HI   0x324u
#define ODC_REG_LATCH1_FALL_LO   0x328u
#define ODC_REG_LATCH1_FALL_HI   0x32Cu
#define ODC_REG_LATCH_FRAC       0x330u
#define ODC_REG_PTP_CTRL         0x400u
#define ODC_REG_PTP_TRIM         0x404u
#define ODC_REG_PTP_TIME_LO      0x408u
#define ODC_REG_PTP_TIME_HI      0x40Cu
#define ODC_REG_PTP_TIME_FRAC    0x410u
#define ODC_REG_PTP_LOAD_LO      0x418u
#define ODC_REG_PTP_LOAD_HI      0x41Cu
#define ODC_REG_PTP_STEP_LO      0x420u
#define ODC_REG_PTP_STEP_HI      0x424u
#define ODC_REG_PAIR_STATUS      0x440u
#define ODC_REG_PAIR_ARM         0x444u
#define ODC_REG_PAIR_SYS_LO      0x448u
#define ODC_REG_PAIR_SYS_HI      0x44Cu
#define ODC_REG_PAIR_PTP_LO      0x450u
#define ODC_REG_PAIR_PTP_HI      0x454u
#define ODC_REG_PAIR_FRAC        0x458u

/*
 * A 64-bit register is read low word first, which snapshots the high word, and
 * written low word first, which stages it until the high-word write.
 * LOAD and STEP are write-only commands that act on the high-word write.
 * The 64-bit registers of the PTP block (0x400 to 0x45F) have a staging
 * register and a snapshot of their own, so the PTP stack and the DC driver
 * can interleave their 64-bit accesses.
 * TRIM is the applied trim, signed, in 2^-32 ns per clock.
 * DELAY, TIME_DIFF, LOOPk, FWDk and RFWDk hold {ns[23:0], frac[7:0]} in 2^-8 ns,
 * TIME_DIFF and LOOPk signed. Out of range they saturate to these values.
 */
#define ODC_DIFF_SAT_NEG         0x80000000u
#define ODC_DIFF_SAT_POS         0x7FFFFFFFu

/* ID */
#define ODC_ID_PORTS_SHIFT       0u
#define ODC_ID_PORTS_MASK        0x00000007u
#define ODC_ID_LATCHES_SHIFT     4u
#define ODC_ID_LATCHES_MASK      0x00000030u
#define ODC_ID_SYNC1             0x00000100u
#define ODC_ID_FINE              0x00000200u
#define ODC_ID_HOLDOVER          0x00000400u
#define ODC_ID_LOOP_DIFF         0x00000800u
#define ODC_ID_GBE               0x00001000u
#define ODC_ID_RING              0x00002000u
#define ODC_ID_PTP               0x00004000u
#define ODC_ID_VERSION_SHIFT     16u
#define ODC_ID_VERSION_MASK      0x00FF0000u
#define ODC_ID_MAGIC_SHIFT       24u
#define ODC_ID_MAGIC_MASK        0xFF000000u
#define ODC_ID_MAGIC             0xDCu
#define ODC_ID_VERSION           0x13u

/* CTRL */
#define ODC_CTRL_SERVO_EN        0x00000001u
#define ODC_CTRL_REFERENCE       0x00000002u

/* IRQ_STATUS and IRQ_ENABLE */
#define ODC_IRQ_SYNC0            (1u << 0)
#define ODC_IRQ_SYNC1            (1u << 1)
#define ODC_IRQ_SYNC_ERR         (1u << 2)
#define ODC_IRQ_SYNC_OVERRUN     (1u << 3)
#define ODC_IRQ_RX_DONE          (1u << 4)
#define ODC_IRQ_TIME_DIFF        (1u << 5)
#define ODC_IRQ_DG_ERR           (1u << 6)
#define ODC_IRQ_LATCH0           (1u << 7)
#define ODC_IRQ_LATCH1           (1u << 8)
#define ODC_IRQ_LATCH_OVERRUN    (1u << 9)
#define ODC_IRQ_LOCK             (1u << 10)
#define ODC_IRQ_PHASE_ALARM      (1u << 11)
#define ODC_IRQ_FREQ_ALARM       (1u << 12)
#define ODC_IRQ_REF_LOST         (1u << 13)
#define ODC_IRQ_STEP             (1u << 14)
#define ODC_IRQ_SPEED            (1u << 15)
#define ODC_IRQ_LINK             (1u << 16)
#define ODC_IRQ_PAIR             (1u << 17)
#define ODC_IRQ_ALL              0x0003FFFFu

/* DG_STATUS */
#define ODC_DG_NOT_READY         0x00000001u
#define ODC_DG_SPACING           0x00000002u
#define ODC_DG_BAD_FRAME         0x00000004u
#define ODC_DG_ABORT             0x00000008u
#define ODC_DG_PARTIAL           0x00000010u
#define ODC_DG_STALE             0x00000020u
#define ODC_DG_RANGE             0x00000040u
#define ODC_DG_IGNORED_BIT       0x00000080u
#define ODC_DG_SPEED             0x00000100u
#define ODC_DG_CIRC              0x00000200u
#define ODC_DG_OLD_DELAY         0x00000400u
#define ODC_DG_STICKY_MASK       0x000007FFu
#define ODC_DG_DELAY_STALE       0x00010000u

/* DG_IGNORED, a host write clears it */
#define ODC_DG_IGNORED_MASK      0x0000FFFFu

/* RX_ARM, a write of any byte arms */
#define ODC_RX_ARM_ARMED         0x00000001u
#define ODC_RX_ARM_PENDING       0x00000002u

/* RX_STATUS */
#define ODC_RX_DONE              0x00000001u
#define ODC_RX_INVALID           0x00000002u
#define ODC_RX_OVERRUN           0x00000004u
#define ODC_RX_ARM_LOST          0x00000008u
#define ODC_RX_CODE_RANGE        0x00000010u
#define ODC_RX_STICKY_MASK       0x0FE0001Fu
#define ODC_RX_VALID_SHIFT       8u
#define ODC_RX_VALID_MASK        0x00000F00u
#define ODC_RX_VALID(port)       (1u << (8u + (port)))
#define ODC_RX_LOOP_RANGE_MASK   0x0000E000u
#define ODC_RX_LOOP_RANGE(port)  (1u << (12u + (port)))
#define ODC_RX_SPEED_SHIFT       16u
#define ODC_RX_SPEED_MASK        0x000F0000u
#define ODC_RX_SPEED(port)       (1u << (16u + (port)))
#define ODC_RX_TAG_MISMATCH_MASK 0x00E00000u
#define ODC_RX_TAG_MISMATCH(port) (1u << (20u + (port)))
#define ODC_RX_SPEED_CHANGED_SHIFT 24u
#define ODC_RX_SPEED_CHANGED_MASK  0x0F000000u
#define ODC_RX_SPEED_CHANGED(port) (1u << (24u + (port)))
#define ODC_RX_REV_MASK          0xE0000000u
#define ODC_RX_REV(port)         (1u << (28u + (port)))

/*
 * FWD_SPEED, the speed tag of FWDk for k = 1 to 3: the speed of port 0 and of
 * port k that the constant was measured for, each 1 for 1 Gb/s
 */
#define ODC_FWD_SPEED_MASK       0x0000003Fu
#define ODC_FWD_SPEED_PORT0(k)   (1u << (2u * (k) - 2u))
#define ODC_FWD_SPEED_PORTK(k)   (1u << (2u * (k) - 1u))

/* FWD_SPEED, the same two tags of RFWDk in bits [13:8] */
#define ODC_RFWD_SPEED_MASK      0x00003F00u
#define ODC_RFWD_SPEED_PORT0(k)  (1u << (8u + 2u * (k) - 2u))
#define ODC_RFWD_SPEED_PORTK(k)  (1u << (8u + 2u * (k) - 1u))

/* RING, REV written by the host or a datagram, REV_ACTIVE the orientation in force */
#define ODC_RING_REV_MASK        0x0000000Eu
#define ODC_RING_REV(port)       (1u << (port))
#define ODC_RING_REV_ACTIVE_MASK 0x00000E00u
#define ODC_RING_REV_ACTIVE(port) (1u << (8u + (port)))

/* LINK, UP read-only, CHANGED write one to clear */
#define ODC_LINK_UP_MASK         0x0000000Fu
#define ODC_LINK_UP(port)        (1u << (port))
#define ODC_LINK_CHANGED_MASK    0x00000F00u
#define ODC_LINK_CHANGED(port)   (1u << (8u + (port)))

/* RX_FRAC, one 8-bit fraction per port */
#define ODC_RX_FRAC_SHIFT(port)  (8u * (port))
#define ODC_RX_FRAC_MASK         0xFFu

/* SERVO_STATUS */
#define ODC_SERVO_STATE_SHIFT    0u
#define ODC_SERVO_STATE_MASK     0x00000003u
#define ODC_SERVO_STATE_FREERUN  0u
#define ODC_SERVO_STATE_ACQUIRE  1u
#define ODC_SERVO_STATE_TRACK    2u
#define ODC_SERVO_STATE_HOLDOVER 3u
#define ODC_SERVO_PHASE_ALARM    0x00000010u
#define ODC_SERVO_FREQ_ALARM     0x00000020u
#define ODC_SERVO_REF_LOST       0x00000040u
#define ODC_SERVO_DROPPED        0x00000080u
#define ODC_SERVO_STICKY_MASK    0x000000F0u

/* HOST_TRIM, signed, bits [31:23] read as the sign */
#define ODC_HOST_TRIM_MASK       0x007FFFFFu

/* SERVO_GAIN, signed 5-bit shift counts */
#define ODC_GAIN_ACQ_P_SHIFT     0u
#define ODC_GAIN_ACQ_I_SHIFT     8u
#define ODC_GAIN_TRACK_P_SHIFT   16u
#define ODC_GAIN_TRACK_I_SHIFT   24u
#define ODC_GAIN_FIELD_MASK      0x1Fu
#define ODC_GAIN_RESET           0x02080409u

/* TRIM_CLAMP, SLEW_ACQ and SLEW_TRACK */
#define ODC_TRIM_FIELD_MASK      0x007FFFFFu
#define ODC_TRIM_CLAMP_MASK      0x003FFFFFu
#define ODC_TRIM_CLAMP_MAX       4026531u

/* LOCK_THRESH, UNLOCK_THRESH and LOCK_COUNT; the thresholds are set in whole ns */
#define ODC_LOCK_THRESH_MASK     0x0000FF00u
#define ODC_UNLOCK_THRESH_MASK   0x00FFFF00u
#define ODC_LOCK_COUNT_MASK      0x000000FFu

/* REF_TIMEOUT and FREERUN_INTERVAL, in clocks */
#define ODC_REF_TIMEOUT_MASK     0x00FFFFFFu
#define ODC_FREERUN_MASK         0x00FFFFFFu
#define ODC_FREERUN_MIN          8u

/* PHASE_ALARM, set in whole ns with bits [7:0] reading as ones, and FREQ_ALARM */
#define ODC_PHASE_ALARM_MASK     0xFFFFFF00u
#define ODC_PHASE_ALARM_FIXED    0x000000FFu
#define ODC_FREQ_ALARM_MASK      0x003FFFFFu

/* SYNC_CTRL */
#define ODC_SYNC_ACT0            0x00000001u
#define ODC_SYNC_ACT1            0x00000002u
#define ODC_SYNC_MODE_SHIFT      2u
#define ODC_SYNC_MODE_MASK       0x0000000Cu
#define ODC_SYNC_MODE_CYCLIC     0u
#define ODC_SYNC_MODE_SINGLE     1u
#define ODC_SYNC_MODE_ACK        2u

/* SYNC_CMD */
#define ODC_SYNC_CMD_UPDATE      0x00000001u
#define ODC_SYNC_CMD_ACK0        0x00000002u
#define ODC_SYNC_CMD_ACK1        0x00000004u

/* SYNC_STATUS */
#define ODC_SYNC_RUN0            0x00000001u
#define ODC_SYNC_RUN1            0x00000002u
#define ODC_SYNC_UPDATE_PENDING  0x00000004u
#define ODC_SYNC_START_LATE      0x00000100u
#define ODC_SYNC_CFG_ERR         0x00000200u
#define ODC_SYNC_LATE0           0x00000400u
#define ODC_SYNC_LATE1           0x00000800u
#define ODC_SYNC_OVERRUN0        0x00001000u
#define ODC_SYNC_OVERRUN1        0x00002000u
#define ODC_SYNC_STICKY_MASK     0x00003F00u

/* SYNC0_WIDTH and SYNC1_DIV */
#define ODC_SYNC0_WIDTH_MASK     0x0003FFFFu
#define ODC_SYNC1_DIV_MASK       0x0000FFFFu

/* LATCH_CTRL */
#define ODC_LATCH_CONT0          0x00000001u
#define ODC_LATCH_CONT1          0x00000002u
#define ODC_LATCH_ARM0           0x00000100u
#define ODC_LATCH_ARM1           0x00000200u

/* LATCH_STATUS, slots 0 to 3 are input 0 rise, input 0 fall, input 1 rise, input 1 fall */
#define ODC_LATCH_NEW_SHIFT      0u
#define ODC_LATCH_NEW_MASK       0x0000000Fu
#define ODC_LATCH_OVERRUN_SHIFT  4u
#define ODC_LATCH_OVERRUN_MASK   0x000000F0u
#define ODC_LATCH_ARMED_SHIFT    8u
#define ODC_LATCH_ARMED_MASK     0x00000F00u
#define ODC_LATCH_STEPPED_SHIFT  12u
#define ODC_LATCH_STEPPED_MASK   0x0000F000u
#define ODC_LATCH_DOMAIN_SHIFT   16u
#define ODC_LATCH_DOMAIN_MASK    0x000F0000u
#define ODC_LATCH_DOMAIN(slot)   (1u << (16u + (slot)))
#define ODC_LATCH_SLOT(input, falling) (2u * (input) + (falling))

/* LATCH_FRAC, one 8-bit fraction per slot */
#define ODC_LATCH_FRAC_SHIFT(slot) (8u * (slot))
#define ODC_LATCH_FRAC_MASK      0xFFu

/* PTP_CTRL, the LATCH domain bits written with byte 0 and PAIR_DG with byte 1 */
#define ODC_PTP_LATCH0_PTP       0x00000001u
#define ODC_PTP_LATCH1_PTP       0x00000002u
#define ODC_PTP_LATCH_PTP(input) (1u << (input))
#define ODC_PTP_PAIR_DG          0x00000100u

/* PTP_TRIM, signed in 2^-32 ns per clock, saturated to this bound on write */
#define ODC_PTP_TRIM_MAX         4026531
#define ODC_PTP_TRIM_MIN         (-4026531)

/* PAIR_STATUS; MODE and TRIGGER take the PAIR_MODE values */
#define ODC_PAIR_ARMED           0x00000001u
#define ODC_PAIR_VALID           0x00000002u
#define ODC_PAIR_STALE           0x00000004u
#define ODC_PAIR_MODE            0x00000008u
#define ODC_PAIR_TRIGGER         0x00000010u

/* PAIR_ARM, a write of byte 0 arms */
#define ODC_PAIR_ARM_MODE_MASK   0x00000001u
#define ODC_PAIR_MODE_NOW        0u
#define ODC_PAIR_MODE_SYNC0      1u

/* PAIR_FRAC, 8-bit fractions in 2^-8 ns */
#define ODC_PAIR_FRAC_SYS_SHIFT  0u
#define ODC_PAIR_FRAC_PTP_SHIFT  8u
#define ODC_PAIR_FRAC_MASK       0xFFu

/* Reset values other than zero; every register of the PTP block resets to zero */
#define ODC_TRIM_CLAMP_RESET       4026531u
#define ODC_SLEW_ACQ_RESET         161000u
#define ODC_SLEW_TRACK_RESET       8000u
#define ODC_LOCK_THRESH_RESET      512u
#define ODC_UNLOCK_THRESH_RESET    25600u
#define ODC_LOCK_COUNT_RESET       16u
#define ODC_REF_TIMEOUT_RESET      0x00100000u
#define ODC_FREERUN_INTERVAL_RESET 16667u
#define ODC_PHASE_ALARM_RESET      0xFFFFFFFFu
#define ODC_FREQ_ALARM_RESET       4026531u
#define ODC_SYNC1_DIV_RESET        1u

#endif /* ODC_REGS_H */
