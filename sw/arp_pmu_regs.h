/*
 * Arroyo-PMU register map for software.
 *
 * Written by hand from the register package of the RTL (arp_reg_pkg) and kept identical to it:
 * byte offsets from the block's base address, field positions and masks, and the encodings that
 * software writes or reads. The specification's register section is the readable form.
 *
 * APB4, 32-bit registers, 16-bit byte address space. Access classes: RW (posted write), RO (a
 * write is refused with a bus error), W1C (write one to clear), CMD (posted command, full 32-bit
 * writes only; reads return zero), CHECKED (the write waits for its result; a refused write ends
 * with a bus error).
 *
 * Security split: the world of an access is the bus's PPROT[1] (0 secure, 1 non-secure); both
 * worlds use these offsets. The comment of each offset gives its attribute: "secure" (secure only),
 * "public" (both worlds), "PD d" / "DVFS k" / "PLL p" (the attribute of that resource, set in
 * the security range), "split" (a field per resource: a non-secure access sees and clears only
 * the fields of non-secure resources) or "banked" (the interrupt registers: each world has its
 * own). A non-secure access to a secure register reads zero and has no effect; it is recorded in
 * SEC_VIOL_INFO / SEC_VIOL_COUNT and, while SEC_CTRL.ERR_EN is set, a read or checked write of
 * it ends with a bus error (a posted write never does).
 */
#ifndef ARP_PMU_REGS_H
#define ARP_PMU_REGS_H

/* ---------------------------------------------------------------------------------------------
 * Identification
 * ------------------------------------------------------------------------------------------- */
#define ARP_ID_VALUE 0x41520100u /* identification, version 1.0 */

/* ---------------------------------------------------------------------------------------------
 * Global registers (byte offsets)
 * ------------------------------------------------------------------------------------------- */
#define ARP_REG_ID            0x0000u /* RO, public */
#define ARP_REG_CONFIG0       0x0004u /* RO, public */
#define ARP_REG_CONFIG1       0x0008u /* RO, public */
#define ARP_REG_IRQ_RAW       0x0010u /* W1C, banked */
#define ARP_REG_IRQ_EN        0x0014u /* RW, banked */
#define ARP_REG_IRQ_STATUS    0x0018u /* RO, banked: IRQ_RAW & IRQ_EN */
#define ARP_REG_PD_DONE       0x0020u /* W1C, split: bit d is PD d */
#define ARP_REG_PD_DENY       0x0024u /* W1C, split: bit d is PD d */
#define ARP_REG_PD_FAULT      0x0028u /* W1C, split: bit d is PD d */
#define ARP_REG_PD_WAKE       0x002Cu /* W1C, split: bit d is PD d */
#define ARP_REG_WAKE_IN       0x0030u /* RO, secure: synchronized wake inputs */
#define ARP_REG_INRUSH_BUDGET 0x0040u /* RW, secure: [9:0] */
#define ARP_REG_INRUSH_AGE    0x0044u /* RW, secure: [7:0] */
#define ARP_REG_INRUSH_STATUS 0x0048u /* RO, secure */
#define ARP_REG_ACK_TIMEOUT   0x004Cu /* RW, secure: [15:0] */
#define ARP_REG_DLY_PRESCALE  0x0050u /* RW, secure: [7:0] */
#define ARP_REG_DEP_STATUS    0x0054u /* RO, secure */
#define ARP_REG_RST_REASON    0x0058u /* RO, secure: reset by power-on only */
#define ARP_REG_SYS_RST       0x005Cu /* CMD, secure: write ARP_SYS_RST_KEY */
#define ARP_REG_RST_STATUS    0x0060u /* RO, split: bit r is the PD of reset domain r */
#define ARP_REG_DEVCH_TIMEOUT 0x0064u /* RW, secure: [15:0] device channel timeout, 0 off */
#define ARP_REG_PD_DEVCH_TO   0x0068u /* W1C, split: bit d, a slot timed out (PD_TO_SLOT) */
#define ARP_REG_PD_FCLR_DONE  0x0070u /* W1C, split: bit d, a fault clear reached OFF */
#define ARP_REG_PD_FCLR_FAIL  0x0074u /* W1C, split: bit d, a fault clear was abandoned */
#define ARP_REG_QSTALL_LIMIT  0x0078u /* RW, secure: [23:0] full-queue stall bound, cycles */
#define ARP_REG_PD_QOVF       0x007Cu /* W1C, split: bit d, a request was dropped at the bound */

#define ARP_SYS_RST_KEY 0x5AFE0001u

/* Reset values of the global configuration registers */
#define ARP_INRUSH_BUDGET_RESET 0x3FFu
#define ARP_INRUSH_AGE_RESET    0x40u
#define ARP_ACK_TIMEOUT_RESET   0x1000u
#define ARP_DLY_PRESCALE_RESET  0x0u
#define ARP_DEVCH_TIMEOUT_RESET 0x0u
#define ARP_DEVCH_TIMEOUT_MASK  0x0000FFFFu
/* Full-queue stall bound: a policy request waits at most QSTALL_LIMIT cycles after its first
 * execute cycle for room in a full queue, then is dropped (PD_QOVF, ARP_IRQ_QOVF); 0: a request
 * to a full queue is dropped at once. No value makes the wait unbounded. */
#define ARP_QSTALL_LIMIT_RESET  0x00100000u
#define ARP_QSTALL_LIMIT_MASK   0x00FFFFFFu

/* CONFIG0 fields */
#define ARP_CONFIG0_NUM_PD_SHIFT   0u
#define ARP_CONFIG0_NUM_PD_MASK    0x000000FFu
#define ARP_CONFIG0_NUM_SLOT_SHIFT 8u
#define ARP_CONFIG0_NUM_SLOT_MASK  0x0000FF00u
#define ARP_CONFIG0_NUM_CLK_SHIFT  16u
#define ARP_CONFIG0_NUM_CLK_MASK   0x00FF0000u
#define ARP_CONFIG0_NUM_RST_SHIFT  24u
#define ARP_CONFIG0_NUM_RST_MASK   0xFF000000u

/* CONFIG1 fields */
#define ARP_CONFIG1_NUM_PLL_SHIFT    0u
#define ARP_CONFIG1_NUM_PLL_MASK     0x0000000Fu
#define ARP_CONFIG1_NUM_DVFS_SHIFT   4u
#define ARP_CONFIG1_NUM_DVFS_MASK    0x000000F0u
#define ARP_CONFIG1_NUM_SENSOR_SHIFT 8u
#define ARP_CONFIG1_NUM_SENSOR_MASK  0x00000F00u
#define ARP_CONFIG1_NUM_BRIDGE_SHIFT 12u
#define ARP_CONFIG1_NUM_BRIDGE_MASK  0x0000F000u
#define ARP_CONFIG1_NUM_WAKE_SHIFT   16u
#define ARP_CONFIG1_NUM_WAKE_MASK    0x00FF0000u
#define ARP_CONFIG1_QDEPTH_SHIFT     24u
#define ARP_CONFIG1_QDEPTH_MASK      0x0F000000u

/* IRQ_RAW / IRQ_EN / IRQ_STATUS bits */
#define ARP_IRQ_DONE_BIT       0u  /* any PD_DONE bit set */
#define ARP_IRQ_DENIED_BIT     1u  /* any PD_DENY bit set */
#define ARP_IRQ_FAULT_BIT      2u  /* any PD_FAULT bit set */
#define ARP_IRQ_DEP_ERR_BIT    3u  /* a dependency write was refused */
#define ARP_IRQ_INRUSH_CFG_BIT 4u  /* a weight above the budget was granted alone */
#define ARP_IRQ_WAKE_BIT       5u  /* any PD_WAKE bit set */
#define ARP_IRQ_PLL_BIT         6u  /* a PLL_EVT bit set */
#define ARP_IRQ_DVFS_BIT        7u  /* a DVFS_EVT bit set */
#define ARP_IRQ_THERM_WARN_BIT  8u  /* a sensor entered or left warm */
#define ARP_IRQ_THERM_HOT_BIT   9u  /* a sensor entered or left hot */
#define ARP_IRQ_THERM_CRIT_BIT  10u /* critical level, or an emergency step event */
#define ARP_IRQ_SENSOR_FAIL_BIT 11u /* a sensor sample timed out */
#define ARP_IRQ_DEVCH_TO_BIT    12u /* a device channel handshake passed DEVCH_TIMEOUT */
#define ARP_IRQ_FCLR_DONE_BIT   13u /* a fault clear reached OFF (PD_FCLR_DONE) */
#define ARP_IRQ_FCLR_FAIL_BIT   14u /* a fault clear was abandoned (PD_FCLR_FAIL) */
#define ARP_IRQ_AVS_BIT         16u /* an AVS_EVT bit set */
#define ARP_IRQ_GOV_BIT         17u /* a GOV_EVT bit set */
#define ARP_IRQ_CLUSTER_BIT     18u /* a CL_EVT bit set */
#define ARP_IRQ_ENERGY_BIT      19u /* a budget decision set an EB_EVT bit */
#define ARP_IRQ_SYS_BIT         20u /* a SYS_EVT bit set (secure only) */
#define ARP_IRQ_DBG_BIT         22u /* a DBG_EVT bit set */
#define ARP_IRQ_QOVF_BIT        23u /* a PD_QOVF bit set: a request dropped at the stall bound */
#define ARP_IRQ_CLKMON_BIT      24u /* a clock monitor fault (monitor m: its PLL's attribute) */
#define ARP_NUM_IRQ             23u /* bit 21 is not built in this release */
#define ARP_IRQ_SEC_VIOL_BIT    15u /* a violation of the security split (secure only) */
#define ARP_IRQ_WKUP_BIT        21u /* a wake-up timer match (comparator j: its own attribute) */

#define ARP_IRQ_DONE       (1u << ARP_IRQ_DONE_BIT)
#define ARP_IRQ_DENIED     (1u << ARP_IRQ_DENIED_BIT)
#define ARP_IRQ_FAULT      (1u << ARP_IRQ_FAULT_BIT)
#define ARP_IRQ_DEP_ERR    (1u << ARP_IRQ_DEP_ERR_BIT)
#define ARP_IRQ_INRUSH_CFG (1u << ARP_IRQ_INRUSH_CFG_BIT)
#define ARP_IRQ_WAKE       (1u << ARP_IRQ_WAKE_BIT)
#define ARP_IRQ_PLL        (1u << ARP_IRQ_PLL_BIT)
#define ARP_IRQ_DVFS       (1u << ARP_IRQ_DVFS_BIT)
#define ARP_IRQ_THERM_WARN (1u << ARP_IRQ_THERM_WARN_BIT)
#define ARP_IRQ_THERM_HOT  (1u << ARP_IRQ_THERM_HOT_BIT)
#define ARP_IRQ_THERM_CRIT (1u << ARP_IRQ_THERM_CRIT_BIT)
#define ARP_IRQ_SENSOR_FAIL (1u << ARP_IRQ_SENSOR_FAIL_BIT)
#define ARP_IRQ_DEVCH_TO   (1u << ARP_IRQ_DEVCH_TO_BIT)
#define ARP_IRQ_FCLR_DONE  (1u << ARP_IRQ_FCLR_DONE_BIT)
#define ARP_IRQ_FCLR_FAIL  (1u << ARP_IRQ_FCLR_FAIL_BIT)
#define ARP_IRQ_AVS        (1u << ARP_IRQ_AVS_BIT)
#define ARP_IRQ_GOV        (1u << ARP_IRQ_GOV_BIT)
#define ARP_IRQ_CLUSTER    (1u << ARP_IRQ_CLUSTER_BIT)
#define ARP_IRQ_ENERGY     (1u << ARP_IRQ_ENERGY_BIT)
#define ARP_IRQ_SEC_VIOL   (1u << ARP_IRQ_SEC_VIOL_BIT)
#define ARP_IRQ_WKUP       (1u << ARP_IRQ_WKUP_BIT) /* in both banks, by comparator */
#define ARP_IRQ_SYS        (1u << ARP_IRQ_SYS_BIT)
#define ARP_IRQ_DBG        (1u << ARP_IRQ_DBG_BIT)
#define ARP_IRQ_QOVF       (1u << ARP_IRQ_QOVF_BIT)
#define ARP_IRQ_CLKMON     (1u << ARP_IRQ_CLKMON_BIT)
/* Sources served (the register package's IRQ_IMPL): 0 to 24 */
#define ARP_IRQ_ALL ((1u << 25) - 1u)

/* The sources whose events name a power domain, PLL, DVFS domain, cluster (by its cluster
 * domain's attribute), wake-up comparator or clock monitor: the only bits of the non-secure bank
 * (the register package's IRQ_NS_SOURCES). The others (DEP_ERR, INRUSH_CFG, the thermal sources,
 * SEC_VIOL, SYS) are secure only: they read zero in the non-secure bank. */
#define ARP_IRQ_NS_SOURCES                                                                         \
  (ARP_IRQ_DONE | ARP_IRQ_DENIED | ARP_IRQ_FAULT | ARP_IRQ_WAKE | ARP_IRQ_PLL | ARP_IRQ_DVFS |     \
   ARP_IRQ_DEVCH_TO | ARP_IRQ_FCLR_DONE | ARP_IRQ_FCLR_FAIL | ARP_IRQ_AVS | ARP_IRQ_GOV |         \
   ARP_IRQ_CLUSTER | ARP_IRQ_ENERGY | ARP_IRQ_WKUP | ARP_IRQ_DBG | ARP_IRQ_QOVF |                 \
   ARP_IRQ_CLKMON)

/* INRUSH_STATUS fields */
#define ARP_INRUSH_STATUS_IN_USE_MASK 0x000003FFu /* weight in use */
#define ARP_INRUSH_STATUS_CFG_ERR     (1u << 16)  /* sticky, cleared with IRQ_RAW bit 4 */

/* DEP_STATUS fields */
#define ARP_DEP_STATUS_BUSY    (1u << 0) /* closure recompute in progress */
#define ARP_DEP_STATUS_REFUSED (1u << 1) /* the last dependency write was refused */

/* RST_REASON fields (causes of the last reset) */
#define ARP_RST_REASON_POR     (1u << 0)
#define ARP_RST_REASON_WARM    (1u << 1)
#define ARP_RST_REASON_WDOG    (1u << 2)
#define ARP_RST_REASON_SW_SYS  (1u << 3)
#define ARP_RST_REASON_THERMAL (1u << 4)

/* ---------------------------------------------------------------------------------------------
 * Per-domain registers: ARP_PD_BASE + d * ARP_PD_STRIDE + offset
 * ------------------------------------------------------------------------------------------- */
#define ARP_PD_BASE   0x0800u
#define ARP_PD_STRIDE 0x0040u

/* Attribute: PD d, except PD_WEIGHT and PD_DEP (secure: inrush weights, dependency matrix) */
#define ARP_PD_REQ       0x00u /* CMD: [2:0] requested mode; 4 to 7 refused */
#define ARP_PD_CTRL      0x04u /* RW */
#define ARP_PD_STATUS    0x08u /* RO */
#define ARP_PD_FAULT_CLR 0x0Cu /* CMD: [0] 1 clears FAULT and drives the domain to OFF */
#define ARP_PD_SLOT      0x10u /* RW: [2s+1:2s] slot type of slot s */
#define ARP_PD_WAKE_MASK 0x14u /* RW: bit per wake input */
#define ARP_PD_WEIGHT    0x18u /* RW, secure: [7:0] logic, [15:8] RAM segment weight */
#define ARP_PD_DEP       0x1Cu /* CHECKED, secure: bit per parent domain */
#define ARP_PD_DLY0      0x20u /* RW: delays of steps 0 to 3, a byte each */
#define ARP_PD_DLY1      0x24u /* RW: steps 4 to 7 */
#define ARP_PD_DLY2      0x28u /* RW: steps 8 to 11 */
#define ARP_PD_DLY3      0x2Cu /* RW: steps 12 to 15 */
#define ARP_PD_TO_SLOT   0x30u /* W1C: [3:0] device slot, [15:8] bridge slot timed out */

#define ARP_PD_ADDR(d, off) (ARP_PD_BASE + (unsigned)(d) * ARP_PD_STRIDE + (unsigned)(off))

#define ARP_PD_WEIGHT_RESET 0x0101u

/* PD_CTRL fields */
#define ARP_PD_CTRL_DYN_EN      (1u << 0)  /* dynamic mode */
#define ARP_PD_CTRL_DIST_MODE   (1u << 1)  /* 0 expander, 1 sequencer */
#define ARP_PD_CTRL_LAT_CRIT    (1u << 2)  /* latency-critical inrush class */
#define ARP_PD_CTRL_ABORT_EN    (1u << 3)  /* dynamic mode: a cancelled entry is aborted */
#define ARP_PD_CTRL_FLOOR_SHIFT 4u         /* [5:4] software floor in dynamic mode */
#define ARP_PD_CTRL_FLOOR_MASK  0x00000030u
#define ARP_PD_CTRL_HYST_SHIFT  16u        /* [31:16] idle hysteresis, aon_clk cycles */
#define ARP_PD_CTRL_HYST_MASK   0xFFFF0000u

/* PD_STATUS fields */
#define ARP_PD_ST_CUR_SHIFT         0u /* [1:0] settled mode */
#define ARP_PD_ST_CUR_MASK          0x00000003u
#define ARP_PD_ST_TGT_SHIFT         2u /* [3:2] effective target */
#define ARP_PD_ST_TGT_MASK          0x0000000Cu
#define ARP_PD_ST_BUSY              (1u << 4)
#define ARP_PD_ST_FAULT             (1u << 5)
#define ARP_PD_ST_RESULT_SHIFT      6u /* [7:6] result of the last request */
#define ARP_PD_ST_RESULT_MASK       0x000000C0u
#define ARP_PD_ST_QLEVEL_SHIFT      8u /* [11:8] request queue level */
#define ARP_PD_ST_QLEVEL_MASK       0x00000F00u
#define ARP_PD_ST_CLK_IDLE          (1u << 12)
#define ARP_PD_ST_RAISE             (1u << 13)
#define ARP_PD_ST_PARENTS_RDY       (1u << 14)
#define ARP_PD_ST_RESULT_HI         (1u << 15) /* bit 2 of the last result (ABORTED) */
#define ARP_PD_ST_FSTEP_SHIFT       16u /* [19:16] step that timed out */
#define ARP_PD_ST_FSTEP_MASK        0x000F0000u
#define ARP_PD_ST_FCODE_SHIFT       20u /* [22:20] fault code */
#define ARP_PD_ST_FCODE_MASK        0x00700000u

/* PD_SLOT fields */
#define ARP_PD_SLOT_SHIFT(s) (2u * (unsigned)(s))
#define ARP_PD_SLOT_MASK(s)  (3u << ARP_PD_SLOT_SHIFT(s))

/* PD_WEIGHT fields */
#define ARP_PD_WEIGHT_LGC_SHIFT 0u
#define ARP_PD_WEIGHT_LGC_MASK  0x000000FFu
#define ARP_PD_WEIGHT_RAM_SHIFT 8u
#define ARP_PD_WEIGHT_RAM_MASK  0x0000FF00u

/* PD_TO_SLOT fields */
#define ARP_PD_TO_SLOT_BIT(s) (1u << (unsigned)(s))         /* device slot s */
#define ARP_PD_TO_BRG_BIT(b)  (1u << (8u + (unsigned)(b))) /* bridge slot of bridge b */

/* Delay registers: the delay of step n is byte (n % 4) of PD_DLY0 + 4 * (n / 4) */
#define ARP_PD_DLY_ADDR(d, n)  ARP_PD_ADDR((d), ARP_PD_DLY0 + 4u * ((unsigned)(n) / 4u))
#define ARP_PD_DLY_SHIFT(n)    (8u * ((unsigned)(n) % 4u))

/* ---------------------------------------------------------------------------------------------
 * Per-clock registers: ARP_CLK_BASE + c * ARP_CLK_STRIDE + offset
 * ------------------------------------------------------------------------------------------- */
#define ARP_CLK_BASE   0x1000u
#define ARP_CLK_STRIDE 0x0008u

#define ARP_CLK_CFG    0x0u /* RW, PD of the clock (topology table) */
#define ARP_CLK_STATUS 0x4u /* RO, PD of the clock */

#define ARP_CLK_ADDR(c, off) (ARP_CLK_BASE + (unsigned)(c) * ARP_CLK_STRIDE + (unsigned)(off))

#define ARP_CLK_CFG_RESET 0x100u /* auto-gating on, ratio 1, reference clock */

/* CLK_CFG fields */
#define ARP_CLK_CFG_SRC_SHIFT  0u  /* [3:0] 0 reference clock, 1 + p PLL p */
#define ARP_CLK_CFG_SRC_MASK   0x0000000Fu
#define ARP_CLK_CFG_DIV_SHIFT  4u  /* [7:4] divider ratio minus one */
#define ARP_CLK_CFG_DIV_MASK   0x000000F0u
#define ARP_CLK_CFG_AUTOGATE   (1u << 8)
#define ARP_CLK_CFG_HYST_SHIFT 16u /* [23:16] idle hysteresis, aon_clk cycles */
#define ARP_CLK_CFG_HYST_MASK  0x00FF0000u

/* CLK_STATUS fields */
#define ARP_CLK_ST_GATE_OPEN (1u << 0)
#define ARP_CLK_ST_QREQN     (1u << 1)
#define ARP_CLK_ST_CFG_BUSY  (1u << 2)
#define ARP_CLK_ST_SRC_SHIFT 4u /* [7:4] source in use */
#define ARP_CLK_ST_SRC_MASK  0x000000F0u
#define ARP_CLK_ST_DIV_SHIFT 8u /* [11:8] ratio minus one in use */
#define ARP_CLK_ST_DIV_MASK  0x00000F00u

/* ---------------------------------------------------------------------------------------------
 * Per reset domain registers: ARP_RST_BASE + r * ARP_RST_STRIDE (RST_CFG; attribute: the PD of
 * the reset domain, topology table)
 * ------------------------------------------------------------------------------------------- */
#define ARP_RST_BASE   0x1400u
#define ARP_RST_STRIDE 0x0004u

#define ARP_RST_ADDR(r) (ARP_RST_BASE + (unsigned)(r) * ARP_RST_STRIDE)

#define ARP_RST_CFG_STAGE_SHIFT 0u /* [2:0] release stage, 0 released first */
#define ARP_RST_CFG_STAGE_MASK  0x00000007u
#define ARP_RST_CFG_SW_ASSERT   (1u << 8)  /* software reset of this reset domain */
#define ARP_RST_CFG_RELEASED    (1u << 16) /* read-only: released and acknowledged */

/* ---------------------------------------------------------------------------------------------
 * Unit ranges: PLL manager, DVFS controller, thermal manager (1 KiB each). A range that the
 * block's release does not serve refuses every access with a bus error.
 * ------------------------------------------------------------------------------------------- */
#define ARP_PLL_BASE     0x2000u
#define ARP_DVFS_BASE    0x2400u
#define ARP_THERMAL_BASE 0x2800u

/* PLL range: globals, then PLL p at ARP_PLL_P_BASE + p * ARP_PLL_P_STRIDE */
#define ARP_PLL_TIMING   0x000u /* RW, secure */
#define ARP_PLL_EVT      0x004u /* W1C, split (PLL p): [p] locked, [8+p] loss, [16+p] error */
#define ARP_PLL_P_BASE   0x080u
#define ARP_PLL_P_STRIDE 0x010u
/* Attribute of the per-PLL registers: PLL p */
#define ARP_PLL_CTRL     0x0u   /* RW: [0] enable, [15:8] setting; each write is a request */
#define ARP_PLL_STATUS   0x4u   /* RO */
#define ARP_PLL_CMD      0x8u   /* CMD: [0] 1 clears the lock-loss count */

#define ARP_PLL_GLB_ADDR(off) (ARP_PLL_BASE + (unsigned)(off))
#define ARP_PLL_ADDR(p, off) \
  (ARP_PLL_BASE + ARP_PLL_P_BASE + (unsigned)(p) * ARP_PLL_P_STRIDE + (unsigned)(off))

#define ARP_PLL_TIMING_RESET 0x42100400u
#define ARP_PLL_TIMING_LOCK_TO_SHIFT  0u  /* [15:0] lock timeout per attempt, 0 none */
#define ARP_PLL_TIMING_LOCK_TO_MASK   0x0000FFFFu
#define ARP_PLL_TIMING_MIN_OFF_SHIFT  16u /* [23:16] minimum off time */
#define ARP_PLL_TIMING_MIN_OFF_MASK   0x00FF0000u
#define ARP_PLL_TIMING_RETRIES_SHIFT  24u /* [27:24] retries */
#define ARP_PLL_TIMING_RETRIES_MASK   0x0F000000u
#define ARP_PLL_TIMING_FILTER_SHIFT   28u /* [31:28] lock-loss filter, 0 as 1 */
#define ARP_PLL_TIMING_FILTER_MASK    0xF0000000u

#define ARP_PLL_EVT_LOCKED(p) (1u << (unsigned)(p))
#define ARP_PLL_EVT_LOSS(p)   (1u << (8u + (unsigned)(p)))
#define ARP_PLL_EVT_ERR(p)    (1u << (16u + (unsigned)(p)))

#define ARP_PLL_CTRL_EN        (1u << 0)
#define ARP_PLL_CTRL_CFG_SHIFT 8u /* [15:8] setting code */
#define ARP_PLL_CTRL_CFG_MASK  0x0000FF00u

#define ARP_PLL_ST_STATE_SHIFT    0u /* [2:0] ARP_PLL_ST_* */
#define ARP_PLL_ST_STATE_MASK     0x00000007u
#define ARP_PLL_ST_LOCKED         (1u << 3)
#define ARP_PLL_ST_FALLBACK       (1u << 4) /* the PLL's clocks are on the reference clock */
#define ARP_PLL_ST_ERROR          (1u << 5)
#define ARP_PLL_ST_PENDING        (1u << 6)
#define ARP_PLL_ST_CFG_SHIFT      7u /* [14:7] setting in use */
#define ARP_PLL_ST_CFG_MASK       0x00007F80u
#define ARP_PLL_ST_LOSS_CNT_SHIFT 15u /* [22:15] lock-loss count */
#define ARP_PLL_ST_LOSS_CNT_MASK  0x007F8000u

#define ARP_PLL_ST_OFF      0u
#define ARP_PLL_ST_FB_ENTER 1u
#define ARP_PLL_ST_OFF_WAIT 2u
#define ARP_PLL_ST_LOCKWAIT 3u
#define ARP_PLL_ST_FB_EXIT  4u
#define ARP_PLL_ST_LOCKED_S 5u
#define ARP_PLL_ST_ERROR_S  6u

/* DVFS range: DVFS domain k at ARP_DVFS_BASE + k * ARP_DVFS_K_STRIDE + offset (attribute:
 * DVFS k) */
#define ARP_DVFS_K_STRIDE 0x100u
#define ARP_DVFS_REQ      0x00u /* CMD: [3:0] requested point; NUM_OPP or above refused */
#define ARP_DVFS_TIMING   0x04u /* RW */
#define ARP_DVFS_STATUS   0x08u /* RO */
#define ARP_DVFS_EVT      0x0Cu /* W1C: [0] done, [1] fault, [2] throttle started */
#define ARP_DVFS_CMD      0x10u /* CMD: [0] 1 clears FAULT */
#define ARP_DVFS_DROOP    0x14u /* RW: [0] droop throttle enable, [31:16] hold cycles */
#define ARP_DVFS_DROOP_CNT 0x18u /* RO: throttles started, saturating */
#define ARP_DVFS_OPP0     0x40u /* RW: point i at 0x40 + 4 i */

#define ARP_DVFS_ADDR(k, off) \
  (ARP_DVFS_BASE + (unsigned)(k) * ARP_DVFS_K_STRIDE + (unsigned)(off))
#define ARP_DVFS_OPP_ADDR(k, i) ARP_DVFS_ADDR((k), ARP_DVFS_OPP0 + 4u * (unsigned)(i))

#define ARP_DVFS_TIMING_RESET        0x01000010u
#define ARP_DVFS_TIMING_SETTLE_SHIFT 0u  /* [15:0] settle cycles */
#define ARP_DVFS_TIMING_SETTLE_MASK  0x0000FFFFu
#define ARP_DVFS_TIMING_TO_SHIFT     16u /* [31:16] regulator timeout, 0 none */
#define ARP_DVFS_TIMING_TO_MASK      0xFFFF0000u

#define ARP_DVFS_ST_FREQ_SHIFT 0u /* [3:0] point of the frequency in use */
#define ARP_DVFS_ST_FREQ_MASK  0x0000000Fu
#define ARP_DVFS_ST_VOLT_SHIFT 4u /* [7:4] point of the voltage in use */
#define ARP_DVFS_ST_VOLT_MASK  0x000000F0u
#define ARP_DVFS_ST_TGT_SHIFT  8u /* [11:8] effective target */
#define ARP_DVFS_ST_TGT_MASK   0x00000F00u
#define ARP_DVFS_ST_REQ_SHIFT  12u /* [15:12] requested point */
#define ARP_DVFS_ST_REQ_MASK   0x0000F000u
#define ARP_DVFS_ST_BUSY       (1u << 16)
#define ARP_DVFS_ST_FAULT      (1u << 17)
#define ARP_DVFS_ST_CAPPED     (1u << 18)
#define ARP_DVFS_ST_EMERGENCY  (1u << 19)
#define ARP_DVFS_ST_STEP_SHIFT 20u /* [22:20] step in progress */
#define ARP_DVFS_ST_STEP_MASK  0x00700000u
#define ARP_DVFS_ST_AVS        (1u << 23) /* the step in flight is an AVS step */
#define ARP_DVFS_ST_THROTTLE   (1u << 24) /* the droop throttle's hold is high */

#define ARP_DVFS_EVT_DONE     (1u << 0)
#define ARP_DVFS_EVT_FAULT    (1u << 1)
#define ARP_DVFS_EVT_THROTTLE (1u << 2)

#define ARP_DVFS_DROOP_RESET      0x00400000u
#define ARP_DVFS_DROOP_EN         (1u << 0)
#define ARP_DVFS_DROOP_HOLD_SHIFT 16u /* [31:16] aon_clk cycles after the input falls */
#define ARP_DVFS_DROOP_HOLD_MASK  0xFFFF0000u

#define ARP_OPP_VCODE_SHIFT 0u  /* [7:0] voltage code */
#define ARP_OPP_VCODE_MASK  0x000000FFu
#define ARP_OPP_PLL_SHIFT   8u  /* [15:8] PLL setting */
#define ARP_OPP_PLL_MASK    0x0000FF00u
#define ARP_OPP_DIV_SHIFT   16u /* [19:16] ratio minus one */
#define ARP_OPP_DIV_MASK    0x000F0000u

/* Thermal range: globals, then sensor s at ARP_TS_S_BASE + s * ARP_TS_S_STRIDE (every register
 * secure) */
#define ARP_TH_CTRL       0x000u /* RW: [7:0] sensor enable, [10:8] averaging k */
#define ARP_TH_PERIOD     0x004u /* RW: [15:0] period, [31:16] sample timeout */
#define ARP_TH_EMG_MASK   0x008u /* RW: bit per power domain */
#define ARP_TH_EMG_TIMING 0x00Cu /* RW: [15:0] trip timeout x16, [31:16] deny retry interval */
#define ARP_TH_TRIG       0x010u /* CMD: ARP_TH_TRIG_KEY starts the emergency */
#define ARP_TH_STATUS     0x014u /* RO */
#define ARP_TH_EVT0       0x018u /* W1C: warm and hot enter / leave per sensor */
#define ARP_TH_EVT1       0x01Cu /* W1C: critical, failed, emergency steps */
#define ARP_TH_MAP        0x020u /* RW: [4s+k] sensor s caps DVFS domain k */
#define ARP_TH_CAP        0x024u /* RW: [8k+3:8k] warm cap, [8k+7:8k+4] hot cap */
#define ARP_TS_S_BASE     0x080u
#define ARP_TS_S_STRIDE   0x010u
#define ARP_TS_THR        0x0u   /* RW: [9:0] warm, [25:16] hot threshold */
#define ARP_TS_CRIT       0x4u   /* RW: [9:0] critical threshold */
#define ARP_TS_HYST       0x8u   /* RW: [7:0] warm, [15:8] hot, [23:16] critical band */
#define ARP_TS_STATUS     0xCu   /* RO */

#define ARP_TH_ADDR(off) (ARP_THERMAL_BASE + (unsigned)(off))
#define ARP_TS_ADDR(s, off) \
  (ARP_THERMAL_BASE + ARP_TS_S_BASE + (unsigned)(s) * ARP_TS_S_STRIDE + (unsigned)(off))

#define ARP_TH_TRIG_KEY          0x5AFE0002u
#define ARP_TH_CTRL_RESET        0x200u
#define ARP_TH_PERIOD_RESET      0x01000040u
#define ARP_TH_EMG_TIMING_RESET  0x00400400u
#define ARP_TS_THR_RESET         0x032002BCu
#define ARP_TS_CRIT_RESET        0x384u
#define ARP_TS_HYST_RESET        0x101010u

#define ARP_TH_CTRL_EN(s)      (1u << (unsigned)(s))
#define ARP_TH_CTRL_K_SHIFT    8u
#define ARP_TH_CTRL_K_MASK     0x00000700u
#define ARP_TH_MAP_BIT(s, k)   (1u << (4u * (unsigned)(s) + (unsigned)(k)))
#define ARP_TH_CAP_WARM_SHIFT(k) (8u * (unsigned)(k))
#define ARP_TH_CAP_HOT_SHIFT(k)  (8u * (unsigned)(k) + 4u)

#define ARP_TH_ST_FAILED_MASK   0x000000FFu /* [7:0] failed sensors */
#define ARP_TH_ST_STEP_SHIFT    8u          /* [9:8] emergency step, ARP_EMG_* */
#define ARP_TH_ST_STEP_MASK     0x00000300u
#define ARP_TH_ST_BY_TIMEOUT    (1u << 10)
#define ARP_TH_ST_BY_TRIG       (1u << 11)
#define ARP_TH_ST_CRIT_SHIFT    16u         /* [23:16] sensors that reached critical */
#define ARP_TH_ST_CRIT_MASK     0x00FF0000u

#define ARP_TH_EVT0_WARM_ENTER(s) (1u << (unsigned)(s))
#define ARP_TH_EVT0_WARM_LEAVE(s) (1u << (8u + (unsigned)(s)))
#define ARP_TH_EVT0_HOT_ENTER(s)  (1u << (16u + (unsigned)(s)))
#define ARP_TH_EVT0_HOT_LEAVE(s)  (1u << (24u + (unsigned)(s)))
#define ARP_TH_EVT1_CRIT(s)       (1u << (unsigned)(s))
#define ARP_TH_EVT1_FAILED(s)     (1u << (8u + (unsigned)(s)))
#define ARP_TH_EVT1_EMG_STARTED   (1u << 16)
#define ARP_TH_EVT1_EMG_DVFS_LOW  (1u << 17)
#define ARP_TH_EVT1_EMG_PD_OFF    (1u << 18)
#define ARP_TH_EVT1_EMG_TRIP      (1u << 19)

#define ARP_TS_ST_AVG_MASK    0x000003FFu /* [9:0] last average */
#define ARP_TS_ST_LEVEL_SHIFT 10u         /* [11:10] level, ARP_TLVL_* */
#define ARP_TS_ST_LEVEL_MASK  0x00000C00u
#define ARP_TS_ST_FAILED      (1u << 12)
#define ARP_TS_ST_VALID       (1u << 13)

#define ARP_TLVL_NORMAL 0u
#define ARP_TLVL_WARM   1u
#define ARP_TLVL_HOT    2u
#define ARP_TLVL_CRIT   3u

#define ARP_EMG_IDLE    0u
#define ARP_EMG_DVFS    1u
#define ARP_EMG_PD_OFF  2u
#define ARP_EMG_TRIPPED 3u

/* AVS range: DVFS domain k at ARP_AVS_BASE + k * ARP_AVS_K_STRIDE + offset */
#define ARP_AVS_BASE     0x3000u
#define ARP_AVS_K_STRIDE 0x100u
#define ARP_AVS_CTRL     0x00u /* RW: [0] enable */
#define ARP_AVS_TIMING   0x04u /* RW: [15:0] period x16 cycles (0 as 1), [31:16] timeout */
#define ARP_AVS_STATUS   0x08u /* RO */
#define ARP_AVS_EVT      0x0Cu /* W1C: [0] limit, [1] timeout, [2] bound */
#define ARP_AVS_CNT0     0x10u /* RO: monitor m at 0x10 + 4 m */
#define ARP_AVS_TGT0     0x40u /* RW: point i at 0x40 + 4 i: [15:0] target, [31:16] band */
#define ARP_AVS_VLIM0    0x80u /* RW: point i: [7:0] vmin, [15:8] vmax */
#define ARP_AVS_OFS0     0xC0u /* RW: point i: [8:0] offset, two's complement */

#define ARP_AVS_ADDR(k, off) \
  (ARP_AVS_BASE + (unsigned)(k) * ARP_AVS_K_STRIDE + (unsigned)(off))

#define ARP_AVS_TIMING_RESET 0x01000040u
#define ARP_AVS_TGT_RESET    0xFFFF0000u
#define ARP_AVS_VLIM_RESET   0x0000FF00u

/* AVS_CTRL fields besides [0] enable: [5:4] up step, [15:8] monitor enables (reset 1 for each
   monitor: Phone 0x00000300, Bring-up 0x00000100). Writing enable m as 1 clears m's failed flag. */
#define ARP_AVS_CTRL_EN         (1u << 0)
#define ARP_AVS_CTRL_STEP_SHIFT 4u
#define ARP_AVS_CTRL_STEP_MASK  0x00000030u
#define ARP_AVS_CTRL_STEP_1     0u /* up step 1 code */
#define ARP_AVS_CTRL_STEP_2     1u /* 2 codes */
#define ARP_AVS_CTRL_STEP_4     2u /* 4 codes (3 also) */
#define ARP_AVS_CTRL_MEN_SHIFT  8u
#define ARP_AVS_CTRL_MEN_MASK   0x0000FF00u
#define ARP_AVS_CTRL_MEN(m)     (1u << (ARP_AVS_CTRL_MEN_SHIFT + (unsigned)(m)))

#define ARP_AVS_ST_STATE_MASK 0x00000007u /* [2:0] loop state, ARP_AVS_ST_* */
#define ARP_AVS_ST_ENTRY_SHIFT 4u         /* [7:4] entry of the last decision */
#define ARP_AVS_ST_ENTRY_MASK 0x000000F0u
#define ARP_AVS_ST_CODE_SHIFT 8u          /* [15:8] its effective code after the decision */
#define ARP_AVS_ST_CODE_MASK  0x0000FF00u
#define ARP_AVS_ST_LOW_SHIFT  16u         /* [31:16] lowest count of the last decision */
#define ARP_AVS_ST_LOW_MASK   0xFFFF0000u

#define ARP_AVS_ST_OFF     0u
#define ARP_AVS_ST_SUSP    1u
#define ARP_AVS_ST_WAIT    2u
#define ARP_AVS_ST_MEASURE 3u
#define ARP_AVS_ST_DECIDE  4u
#define ARP_AVS_ST_ADJUST  5u
#define ARP_AVS_ST_STOPPED 6u /* enabled, no monitor takes part (each disabled or failed) */

#define ARP_AVS_EVT_LIMIT   (1u << 0)
#define ARP_AVS_EVT_TIMEOUT (1u << 1)
#define ARP_AVS_EVT_BOUND   (1u << 2)
#define ARP_AVS_EVT_NONE    (1u << 3) /* the loop entered STOPPED */

#define ARP_AVS_CNT_MASK  0x0000FFFFu /* [15:0] last count */
#define ARP_AVS_CNT_VALID (1u << 16)
#define ARP_AVS_CNT_TOUT  (1u << 17)
#define ARP_AVS_CNT_FAILED (1u << 18) /* left out of rounds until its enable is written 1 */
#define ARP_AVS_OFS_MASK  0x000001FFu

/* Governor range: DVFS domain k at ARP_GOV_BASE + k * ARP_GOV_K_STRIDE + offset */
#define ARP_GOV_BASE     0x3400u
#define ARP_GOV_K_STRIDE 0x100u
#define ARP_GOV_CTRL     0x00u /* RW: [0] en, [1] sel, [2] jump, [7:4] window exponent */
#define ARP_GOV_THR      0x04u /* RW: [8:0] up, [24:16] down threshold (256 = all busy) */
#define ARP_GOV_HYST     0x08u /* RW: [7:0] up windows, [15:8] down windows (0 as 1) */
#define ARP_GOV_PTS      0x0Cu /* RW: [3:0] minimum, [11:8] maximum, [19:16] up point */
#define ARP_GOV_STATUS   0x10u /* RO */
#define ARP_GOV_BUSY     0x14u /* RO: [26:0] busy count of the window in progress */
#define ARP_GOV_DECS     0x18u /* RO: [15:0] up, [31:16] down decisions */
#define ARP_GOV_EVT      0x1Cu /* W1C: [0] request */
#define ARP_GOV_CMD      0x20u /* CMD: [0] 1 clears GOV_DECS */

#define ARP_GOV_ADDR(k, off) \
  (ARP_GOV_BASE + (unsigned)(k) * ARP_GOV_K_STRIDE + (unsigned)(off))

#define ARP_GOV_CTRL_EN         (1u << 0)
#define ARP_GOV_CTRL_SEL        (1u << 1)
#define ARP_GOV_CTRL_JUMP       (1u << 2)
#define ARP_GOV_CTRL_WEXP_SHIFT 4u /* window of 2^(8 + value) cycles */
#define ARP_GOV_CTRL_WEXP_MASK  0x000000F0u
#define ARP_GOV_THR_RESET       0x004000C0u
#define ARP_GOV_HYST_RESET      0x00000401u

#define ARP_GOV_ST_UTIL_MASK   0x000001FFu /* [8:0] utilization of the last window */
#define ARP_GOV_ST_VALID       (1u << 9)
#define ARP_GOV_ST_HOLD        (1u << 10)
#define ARP_GOV_ST_LAST_SHIFT  12u /* [15:12] point of the last request */
#define ARP_GOV_ST_LAST_MASK   0x0000F000u
#define ARP_GOV_ST_UPRUN_SHIFT 16u /* [23:16] up run */
#define ARP_GOV_ST_DNRUN_SHIFT 24u /* [31:24] down run */

#define ARP_GOV_EVT_REQ (1u << 0)

/* ---------------------------------------------------------------------------------------------
 * Cluster range (0x3800): cluster k at ARP_CLUSTER_BASE + k * ARP_CL_K_STRIDE + offset
 * ------------------------------------------------------------------------------------------- */
#define ARP_CLUSTER_BASE  0x3800u
#define ARP_CL_K_STRIDE   0x020u
#define ARP_CL_CTRL       0x00u /* RW: [0] enable, [5:4] idle mode, [12:8] cluster domain */
#define ARP_CL_MEMBERS    0x04u /* RW: bit per member domain */
#define ARP_CL_HYST       0x08u /* RW: [23:0] residency hysteresis, aon_clk cycles */
#define ARP_CL_STATUS     0x0Cu /* RO */
#define ARP_CL_MDOWN      0x10u /* RO: bit per member: down */
#define ARP_CL_COUNT      0x14u /* RO: [15:0] cluster-down entries, [31:16] aborts */
#define ARP_CL_EVT        0x18u /* W1C */
#define ARP_CL_CMD        0x1Cu /* CMD: [0] 1 clears CL_COUNT */
#define ARP_CL_ADDR(k, off) \
  (ARP_CLUSTER_BASE + (unsigned)(k) * ARP_CL_K_STRIDE + (unsigned)(off))

#define ARP_CL_CTRL_EN          (1u << 0)
#define ARP_CL_CTRL_MODE_SHIFT  4u /* [5:4] idle mode, ARP_MODE_* below ON */
#define ARP_CL_CTRL_MODE_MASK   0x00000030u
#define ARP_CL_CTRL_DOM_SHIFT   8u /* [12:8] cluster domain */
#define ARP_CL_CTRL_DOM_MASK    0x00001F00u
#define ARP_CL_HYST_MASK        0x00FFFFFFu
#define ARP_CL_ST_STATE_MASK    0x00000003u /* ARP_CL_STATE_* */
#define ARP_CL_ST_MEMBERS_DOWN  (1u << 2)
#define ARP_CL_ST_CLUSTER_DOWN  (1u << 3)
#define ARP_CL_ST_CFG_ERR       (1u << 4)
#define ARP_CL_ST_ERR_DOM       (1u << 8)  /* domain out of range or in its member set */
#define ARP_CL_ST_ERR_MODE      (1u << 9)  /* idle mode ON */
#define ARP_CL_ST_ERR_COUNT     (1u << 10) /* member set empty or too large */
#define ARP_CL_ST_ERR_NOT_CHILD (1u << 11) /* a member not a dependency child */
#define ARP_CL_ST_ERR_SHARED    (1u << 12) /* another enabled cluster names the domain */
#define ARP_CL_COUNT_DOWN_MASK  0x0000FFFFu
#define ARP_CL_COUNT_ABORT_SHIFT 16u
#define ARP_CL_EVT_DOWN         (1u << 0)
#define ARP_CL_EVT_ABORT        (1u << 1)
#define ARP_CL_EVT_CFG_ERR      (1u << 2)

#define ARP_CL_STATE_IDLE  0u
#define ARP_CL_STATE_RUN   1u
#define ARP_CL_STATE_COUNT 2u
#define ARP_CL_STATE_HOLD  3u

/* ---------------------------------------------------------------------------------------------
 * Energy ranges: counters and weights per power domain (ARP_ENERGY_BASE), budget throttling and
 * power factors per DVFS domain (ARP_ENERGY2_BASE)
 * ------------------------------------------------------------------------------------------- */
#define ARP_ENERGY_BASE  0x3C00u
#define ARP_ENERGY2_BASE 0x4000u

/* Energy range: power domain d at ARP_ENERGY_BASE + d * ARP_EN_D_STRIDE + offset */
#define ARP_EN_D_STRIDE 0x20u
#define ARP_EN_CNT_LO   0x00u /* RO: counter [31:0]; the read takes the snapshot of the high word */
#define ARP_EN_CNT_HI   0x04u /* RO: [15:0] snapshot of counter [47:32], [31] saturated */
#define ARP_EN_W_ON     0x08u /* RW: [15:0] ON running weight, [31:16] ON idle-gated weight */
#define ARP_EN_W_RET    0x0Cu /* RW: [15:0] MEM_RET weight, [31:16] FULL_RET weight */
#define ARP_EN_W_OFF    0x10u /* RW: [15:0] OFF weight */
#define ARP_EN_CMD      0x14u /* CMD: [0] 1 clears the counter and its saturation flag */
#define ARP_EN_PW       0x18u /* RO: [23:0] present weight, [26:24] class, [28] pending */

#define ARP_EN_ADDR(d, off) \
  (ARP_ENERGY_BASE + (unsigned)(d) * ARP_EN_D_STRIDE + (unsigned)(off))

#define ARP_EN_W_ON_RESET    0x00400100u
#define ARP_EN_W_RET_RESET   0x00100004u
#define ARP_EN_W_OFF_RESET   0x00000000u
#define ARP_EN_CNT_HI_MASK   0x0000FFFFu
#define ARP_EN_CNT_HI_SAT    (1u << 31)
#define ARP_EN_PW_MASK       0x00FFFFFFu
#define ARP_EN_PW_CLS_SHIFT  24u /* [26:24] class, ARP_EN_CLS_* */
#define ARP_EN_PW_CLS_MASK   0x07000000u
#define ARP_EN_PW_PENDING    (1u << 28)

#define ARP_EN_CLS_OFF      0u
#define ARP_EN_CLS_MEM_RET  1u
#define ARP_EN_CLS_FULL_RET 2u
#define ARP_EN_CLS_ON_RUN   3u
#define ARP_EN_CLS_ON_IDLE  4u

/* Second energy range: DVFS domain k at ARP_ENERGY2_BASE + k * ARP_EB_K_STRIDE + offset */
#define ARP_EB_K_STRIDE  0x80u
#define ARP_EB_CTRL      0x00u /* RW: enable, window exponent, floor, release windows */
#define ARP_EB_GROUP     0x04u /* RW: bit per power domain of the budget group */
#define ARP_EB_BUDGET    0x08u /* RW: budget, average weight per cycle */
#define ARP_EB_RELEASE   0x0Cu /* RW: release level, average weight per cycle */
#define ARP_EB_STATUS    0x10u /* RO */
#define ARP_EB_EVT       0x14u /* W1C: [0] lowered, [1] over at the floor, [2] raised */
#define ARP_EB_LAST_LO   0x18u /* RO: last window's energy [31:0]; the read takes the snapshot */
#define ARP_EB_LAST_HI   0x1Cu /* RO: [20:0] snapshot of [52:32] */
#define ARP_EB_PF0       0x20u /* RW: EB_PF_j at 0x20 + 4 j: points 2j and 2j + 1 */

#define ARP_EB_ADDR(k, off) \
  (ARP_ENERGY2_BASE + (unsigned)(k) * ARP_EB_K_STRIDE + (unsigned)(off))
#define ARP_EB_PF_ADDR(k, i) ARP_EB_ADDR((k), ARP_EB_PF0 + 4u * ((unsigned)(i) / 2u))
#define ARP_EB_PF_SHIFT(i)   (16u * ((unsigned)(i) % 2u))

#define ARP_EB_CTRL_RESET      0x01001000u
#define ARP_EB_BUDGET_RESET    0xFFFFFFFFu
#define ARP_EB_RELEASE_RESET   0x00000000u
#define ARP_EB_PF_RESET        0x01000100u
#define ARP_EB_PF_ONE          0x0100u /* power factor 1.0 (8 fraction bits) */
#define ARP_EB_CTRL_EN         (1u << 0)
#define ARP_EB_CTRL_WIN_SHIFT  8u  /* [12:8] window exponent, clamped to 4 .. 24 */
#define ARP_EB_CTRL_WIN_MASK   0x00001F00u
#define ARP_EB_CTRL_FLOOR_SHIFT 16u /* [19:16] floor point */
#define ARP_EB_CTRL_FLOOR_MASK 0x000F0000u
#define ARP_EB_CTRL_NREL_SHIFT 24u /* [27:24] release windows, 0 acts as 1 */
#define ARP_EB_CTRL_NREL_MASK  0x0F000000u
#define ARP_EB_ST_CAP_MASK     0x0000000Fu /* [3:0] throttle cap */
#define ARP_EB_ST_RCNT_SHIFT   8u          /* [11:8] release count */
#define ARP_EB_ST_RCNT_MASK    0x00000F00u
#define ARP_EB_ST_EN           (1u << 16)
#define ARP_EB_ST_OVER         (1u << 17)
#define ARP_EB_ST_UNDER        (1u << 18)
#define ARP_EB_EVT_LOWERED     (1u << 0)
#define ARP_EB_EVT_FLOOR       (1u << 1)
#define ARP_EB_EVT_RAISED      (1u << 2)
#define ARP_EB_LAST_HI_MASK    0x001FFFFFu

/* ---------------------------------------------------------------------------------------------
 * Encodings
 * ------------------------------------------------------------------------------------------- */
/* Power mode (PD_REQ, PD_CTRL floor, PD_STATUS modes) */
#define ARP_MODE_OFF      0u
#define ARP_MODE_MEM_RET  1u
#define ARP_MODE_FULL_RET 2u
#define ARP_MODE_ON       3u

/* Result of a policy request (PD_STATUS last result) */
#define ARP_RES_NONE   0u
#define ARP_RES_DONE   1u
#define ARP_RES_DENIED 2u
#define ARP_RES_FAULT  3u
#define ARP_RES_ABORTED 4u /* {PD_STATUS [15], [7:6]}: an entry cancelled before the sequencer */

/* Fault code (PD_STATUS) */
#define ARP_FLT_NONE   0u
#define ARP_FLT_SW_LGC 1u /* logic switch segment acknowledge timeout */
#define ARP_FLT_SW_RAM 2u /* RAM switch segment acknowledge timeout */
#define ARP_FLT_CLK    3u /* clock controller acknowledge timeout */
#define ARP_FLT_RST    4u /* reset controller acknowledge timeout */

/* Device slot type (PD_SLOT); 3 is written as absent (stored and read back as 0) */
#define ARP_SLOT_ABSENT 0u
#define ARP_SLOT_PCH    1u
#define ARP_SLOT_QCH    2u

/* Distributor mode (PD_CTRL) */
#define ARP_DIST_EXPANDER  0u
#define ARP_DIST_SEQUENCER 1u

/* Step names: index of a step's delay in PD_DLY0..3, and PD_STATUS fault step */
#define ARP_STEP_NONE          0u
#define ARP_STEP_LGC_ON        1u
#define ARP_STEP_LGC_OFF       2u
#define ARP_STEP_LGC_ON_ONRET  3u
#define ARP_STEP_LGC_ONRET_RET 4u
#define ARP_STEP_LGC_RET_ONRET 5u
#define ARP_STEP_LGC_ONRET_ON  6u
#define ARP_STEP_RAM_ON        7u
#define ARP_STEP_RAM_OFF       8u
#define ARP_STEP_RAM_ON_ONRET  9u
#define ARP_STEP_RAM_ONRET_RET 10u
#define ARP_STEP_RAM_RET_ONRET 11u
#define ARP_STEP_RAM_ONRET_ON  12u
#define ARP_STEP_SAVE          13u /* retention save strobe width */
#define ARP_STEP_RESTORE       14u /* retention restore strobe width */
#define ARP_STEP_ISO           15u /* isolation settle time */
#define ARP_NUM_DLY            16u

/* Upper bounds of the configuration (register fields are sized by these) */
#define ARP_MAX_PD   32u
#define ARP_MAX_SLOT 4u
#define ARP_MAX_CLK  64u
#define ARP_MAX_RST  32u
#define ARP_MAX_WAKE 32u
#define ARP_MAX_PLL    8u
#define ARP_MAX_DVFS   4u
#define ARP_MAX_OPP    16u
#define ARP_MAX_SENSOR 8u
#define ARP_MAX_BRIDGE 8u
#define ARP_MAX_CLUSTER 8u

/* ---------------------------------------------------------------------------------------------
 * Security range (every register secure)
 * ------------------------------------------------------------------------------------------- */
#define ARP_SEC_BASE 0x2C00u

#define ARP_SEC_CTRL       0x000u /* RW: [0] ERR_EN, bus error on violating reads/checked writes */
#define ARP_SEC_LOCK       0x004u /* RW: [0] write-once lock of the attributes (power-on reset) */
#define ARP_SEC_PD_NS      0x008u /* RW: bit d, power domain d non-secure */
#define ARP_SEC_DVFS_NS    0x00Cu /* RW: bit k, DVFS domain k non-secure */
#define ARP_SEC_PLL_NS     0x010u /* RW: bit p, PLL p non-secure */
#define ARP_SEC_WKUP_NS    0x014u /* RW: bit j, wake-up timer comparator j non-secure */
#define ARP_SEC_VIOL_INFO  0x020u /* RO: first violation since the last clear */
#define ARP_SEC_VIOL_COUNT 0x024u /* RO: [7:0] violations, saturating at 255 */
#define ARP_SEC_VIOL_CLR   0x028u /* CMD: [0] 1 clears SEC_VIOL_INFO and SEC_VIOL_COUNT */
#define ARP_SEC_VIOL_POP   0x02Cu /* RO: read and clear of the record (fields below) */

#define ARP_SEC_ADDR(off) (ARP_SEC_BASE + (unsigned)(off))

#define ARP_SEC_CTRL_ERR_EN         (1u << 0)
#define ARP_SEC_LOCK_LOCKED         (1u << 0)
#define ARP_SEC_VIOL_INFO_ADDR_MASK 0x0000FFFFu /* word address of the first violation */
#define ARP_SEC_VIOL_INFO_WRITE     (1u << 16)  /* the first violation was a write */
#define ARP_SEC_VIOL_INFO_VALID     (1u << 31)  /* a violation was recorded */
#define ARP_SEC_VIOL_COUNT_MASK     0x000000FFu
#define ARP_SEC_VIOL_COUNT_MAX      255u
/* SEC_VIOL_POP: [15:0] and [16] as SEC_VIOL_INFO, [27:20] the count, [31] valid; the read
 * clears the record in the cycle it executes, so no violation is lost between read and clear */
#define ARP_SEC_VIOL_POP_CNT_SHIFT  20u
#define ARP_SEC_VIOL_POP_CNT_MASK   0x0FF00000u

/* ---------------------------------------------------------------------------------------------
 * System power-state range (every register secure): globals, then row r at
 * ARP_SYS_BASE + ARP_SYS_ROW_BASE + r * ARP_SYS_ROW_STRIDE + offset
 * ------------------------------------------------------------------------------------------- */
#define ARP_SYS_BASE 0x4400u

#define ARP_SYS_CTRL     0x000u /* RW: [0] SLEEP_EN, [1] PARTIAL_BACK, [10:8] SLEEP_ROW */
#define ARP_SYS_CMD      0x004u /* CMD: [2:0] row, [8] HOLD, [31] RELEASE */
#define ARP_SYS_WAKE_EN  0x008u /* RW: bit i, wake input i wakes the system */
#define ARP_SYS_WAKE_SRC 0x00Cu /* RW: [7:0] timer comparators, [16] secure, [17] non-secure line */
#define ARP_SYS_STATUS   0x010u /* RO: fields below */
#define ARP_SYS_PARTIAL  0x014u /* RO: bit d, domain d left a move */
#define ARP_SYS_COUNT    0x018u /* RO: [15:0] sleep entries, [31:16] partial entries */
#define ARP_SYS_EVT      0x01Cu /* W1C: fields below */

#define ARP_MAX_SYS_ROW    8u /* rows of the table, at most (Phone 8, Bring-up 4) */
#define ARP_SYS_ROW_BASE   0x100u
#define ARP_SYS_ROW_STRIDE 0x020u
#define ARP_SYS_ROW_MASK   0x00u /* RW: bit d, power domain d takes part */
#define ARP_SYS_ROW_CFG    0x04u /* RW: [2:0] wake row, [11:8] bit k, DVFS domain k takes part */
#define ARP_SYS_ROW_OPP    0x08u /* RW: [4k+3:4k] point of DVFS domain k */
#define ARP_SYS_ROW_MODE0  0x10u /* RW: [2d+1:2d] mode of domain d < 16 (ARP_MODE_*) */
#define ARP_SYS_ROW_MODE1  0x14u /* RW: domains 16 to 31 */

#define ARP_SYS_ADDR(off) (ARP_SYS_BASE + (unsigned)(off))
#define ARP_SYS_ROW_ADDR(r, off)                                                                  \
  (ARP_SYS_BASE + ARP_SYS_ROW_BASE + (unsigned)(r) * ARP_SYS_ROW_STRIDE + (unsigned)(off))

#define ARP_SYS_CTRL_SLEEP_EN     (1u << 0)
#define ARP_SYS_CTRL_PARTIAL_BACK (1u << 1)
#define ARP_SYS_CTRL_ROW_SHIFT    8u
#define ARP_SYS_CMD_HOLD          (1u << 8)
#define ARP_SYS_CMD_RELEASE       (1u << 31)
#define ARP_SYS_SRC_IRQ_S         (1u << 16)
#define ARP_SYS_SRC_IRQ_NS        (1u << 17)
#define ARP_SYS_ST_CUR_ROW_MASK   0x00000007u
#define ARP_SYS_ST_TGT_ROW_SHIFT  4u
#define ARP_SYS_ST_ENTRY          (1u << 8)
#define ARP_SYS_ST_EXIT           (1u << 9)
#define ARP_SYS_ST_PARTIAL        (1u << 10)
#define ARP_SYS_ST_SLEEP          (1u << 11)
#define ARP_SYS_ST_HOLD           (1u << 12)
#define ARP_SYS_ST_REQ            (1u << 13)
#define ARP_SYS_ST_CAUSE_WAKE     (1u << 16) /* an enabled wake input */
#define ARP_SYS_ST_CAUSE_TIMER    (1u << 17) /* an enabled timer comparator match */
#define ARP_SYS_ST_CAUSE_IRQ      (1u << 18) /* an enabled interrupt line */
#define ARP_SYS_ST_CAUSE_REQ      (1u << 19) /* the sleep request fell early */
#define ARP_SYS_ST_CAUSE_PARTIAL  (1u << 20) /* the return after a partial entry */
#define ARP_SYS_EVT_MOVE_DONE     (1u << 0)
#define ARP_SYS_EVT_WAKE_DONE     (1u << 1)
#define ARP_SYS_EVT_PARTIAL       (1u << 2)
#define ARP_SYS_EVT_CMD_ERR       (1u << 3)

/* ---------------------------------------------------------------------------------------------
 * Debug power request range: bit d of each register belongs to power domain d (split)
 * ------------------------------------------------------------------------------------------- */
#define ARP_DBG_BASE 0x4C00u

#define ARP_DBG_REQ 0x000u /* RO: bit d, synchronized debug power-up request of domain d */
#define ARP_DBG_ACK 0x004u /* RO: bit d, its acknowledge */
#define ARP_DBG_EVT 0x008u /* W1C: bit d, request rose or acknowledge fell to the emergency */

#define ARP_DBG_ADDR(off) (ARP_DBG_BASE + (unsigned)(off))

/* Wake-up timer range (release after the next). Timestamp words are public: secure software reads
 * WK_TS_LO then WK_TS_HI, non-secure software WK_TS_NS_LO then WK_TS_NS_HI; each low-word read
 * takes its pair's snapshot of the high word, so the two reads give one 64-bit value. Comparator
 * j (j < NUM_WKUP_CMP: Phone 4, Bring-up 2) at ARP_WK_J_BASE + j * ARP_WK_J_STRIDE, with the
 * attribute of SEC_WKUP_NS bit j. */
#define ARP_WKUP_BASE      0x4800u
#define ARP_WK_TS_LO       0x000u /* RO: timestamp [31:0]; takes the secure snapshot */
#define ARP_WK_TS_HI       0x004u /* RO: the secure snapshot of [63:32] */
#define ARP_WK_TS_NS_LO    0x008u /* RO: timestamp [31:0]; takes the non-secure snapshot */
#define ARP_WK_TS_NS_HI    0x00Cu /* RO: the non-secure snapshot of [63:32] */
#define ARP_WK_J_BASE      0x040u
#define ARP_WK_J_STRIDE    0x020u
#define ARP_WK_CTRL        0x00u /* RW: [0] enable (a one-shot match clears it), [1] periodic */
#define ARP_WK_VAL_LO      0x04u /* RW: value [31:0] (a periodic match advances it) */
#define ARP_WK_VAL_HI      0x08u /* RW: value [63:32] */
#define ARP_WK_IVAL        0x0Cu /* RW: interval of a periodic comparator, cycles (0 as 1) */
#define ARP_WK_MASK        0x10u /* RW: bit d: wake power domain d at a match */
#define ARP_WK_EVT         0x14u /* W1C: [0] match, [1] late */
#define ARP_WKUP_MAX_CMP   8u

#define ARP_WKUP_ADDR(off) (ARP_WKUP_BASE + (unsigned)(off))
#define ARP_WK_ADDR(j, off)                                                                      \
  (ARP_WKUP_BASE + ARP_WK_J_BASE + (unsigned)(j) * ARP_WK_J_STRIDE + (unsigned)(off))

#define ARP_WK_CTRL_EN       (1u << 0)
#define ARP_WK_CTRL_PERIODIC (1u << 1)
#define ARP_WK_EVT_MATCH     (1u << 0)
#define ARP_WK_EVT_LATE      (1u << 1) /* the timestamp had passed the value at the match */

/* Security range: SEC_WKUP_NS, bit j: comparator j non-secure (reset secure, frozen by the lock) */
#define ARP_SEC_WKUP_NS 0x014u

/* Clock frequency monitor range: PLL p's monitor at ARP_CM_M_STRIDE * p (p < NUM_PLL, attribute
 * of PLL p), the reference clock's at ARP_CM_REF_BASE (secure only). Each counts its clock's
 * edges over a window of CM_WIN aon_clk cycles; a count below CM_LOW or above CM_HIGH for RUN
 * consecutive judged windows is a range fault, a judged window with no answer from the clock (a
 * stopped clock) a no-edge fault at once. A PLL's window is judged only while the PLL is locked.
 * Every monitor is disabled at reset. */
#define ARP_CLKMON_BASE    0x5800u
#define ARP_CM_M_STRIDE    0x020u
#define ARP_CM_REF_BASE    0x100u
#define ARP_CLKMON_REF     8u /* monitor index of the reference clock in the driver's calls */
#define ARP_CM_CTRL        0x00u /* RW: [0] enable, [1] fallback enable (PLL only), [7:4] run */
#define ARP_CM_WIN         0x04u /* RW: [15:0] window, aon_clk cycles (below 32 as 32) */
#define ARP_CM_LOW         0x08u /* RW: [19:0] low limit */
#define ARP_CM_HIGH        0x0Cu /* RW: [19:0] high limit */
#define ARP_CM_STATUS      0x10u /* RO: the last decided window (fields below) */
#define ARP_CM_EVT         0x14u /* W1C: [0] range fault, [1] no-edge fault */

#define ARP_CM_ADDR(m, off)                                                                      \
  (ARP_CLKMON_BASE + (((unsigned)(m) == ARP_CLKMON_REF) ? ARP_CM_REF_BASE                       \
                                                         : (unsigned)(m) * ARP_CM_M_STRIDE) +    \
   (unsigned)(off))

#define ARP_CM_CTRL_EN        (1u << 0)
#define ARP_CM_CTRL_FB_EN     (1u << 1) /* a fault is a lock loss of the PLL (relock) */
#define ARP_CM_CTRL_RUN_SHIFT 4u        /* consecutive out-of-range windows, 0 as 1 */
#define ARP_CM_CTRL_RUN_MASK  0x000000F0u
#define ARP_CM_WIN_RESET      0x400u
#define ARP_CM_WIN_MIN        32u
#define ARP_CM_WIN_MASK       0x0000FFFFu
#define ARP_CM_CNT_MASK       0x000FFFFFu /* limits and count */
#define ARP_CM_HIGH_RESET     0x000FFFFFu
#define ARP_CM_CNT_SAT        0x00080000u /* the count stops here */
#define ARP_CM_ST_COUNT_MASK  0x000FFFFFu /* count of the window, 0 without an answer */
#define ARP_CM_ST_NO_ANS      (1u << 20)  /* the window had no answer */
#define ARP_CM_ST_OOR         (1u << 21)  /* judged and out of range */
#define ARP_CM_ST_JUDGED      (1u << 22)  /* the count was compared with the limits */
#define ARP_CM_ST_JUDGE       (1u << 23)  /* the monitor's judged input now */
#define ARP_CM_ST_RUN_SHIFT   24u
#define ARP_CM_ST_RUN_MASK    0x0F000000u
#define ARP_CM_EVT_RANGE      (1u << 0)
#define ARP_CM_EVT_NO_EDGE    (1u << 1)

#endif /* ARP_PMU_REGS_H */
