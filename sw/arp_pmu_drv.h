/*
 * Arroyo-PMU driver: a small set of calls over the register map of arp_pmu_regs.h.
 *
 * The integrator supplies the register accessors (function pointers in arp_pmu_t), so the driver
 * makes no assumption about the bus, the base address or the error reporting of the system:
 * - read32 / write32 take a byte offset from the block's base address;
 * - they return 0 when the access completed without error and nonzero when the bus reported an
 *   error response (APB PSLVERR), if the system can report it; a system that cannot returns 0,
 *   and the driver then also reads the block's status registers where it matters (checked
 *   dependency writes: DEP_STATUS).
 *
 * Requests are posted writes: a call returns when the write has been accepted, not when the
 * transition is done. arp_pmu_wait() polls a bounded number of times for the completion.
 * The calls are not reentrant for one domain: one caller drives a domain's requests.
 *
 * Security split: one arp_pmu_t serves one world, the one whose PPROT[1] its accessors drive
 * (arp_pmu_t.world, set before arp_pmu_init()). The secure view has every call. The non-secure
 * view refuses, with ARP_PMU_ERR_WORLD and before any access, the calls that reach only
 * secure-only registers (dependencies, device channel timeout, thermal, security); its
 * interrupt calls work on the non-secure bank (ARP_IRQ_NS_SOURCES). A non-secure call on a
 * resource that secure software left secure reads zero and has no effect (a bus error on reads
 * while SEC_CTRL.ERR_EN is set); the driver cannot see the attributes from that world.
 */
#ifndef ARP_PMU_DRV_H
#define ARP_PMU_DRV_H

#include <stdint.h>

#include "arp_pmu_regs.h"

/* Return codes */
#define ARP_PMU_OK          0
#define ARP_PMU_ERR_BUS     (-1) /* the bus reported an error response */
#define ARP_PMU_ERR_ARG     (-2) /* argument out of range for this configuration */
#define ARP_PMU_ERR_TIMEOUT (-3) /* the bounded poll ended without the expected state */
#define ARP_PMU_ERR_DENIED  (-4) /* the request completed DENIED (a device denied) */
#define ARP_PMU_ERR_FAULT   (-5) /* the request completed in FAULT */
#define ARP_PMU_ERR_CYCLE   (-6) /* dependency write refused: it would create a cycle */
#define ARP_PMU_ERR_ID      (-7) /* identification register does not match */
#define ARP_PMU_ERR_PLL     (-8) /* the PLL ended in its lock-error state */
/* A fault clear was abandoned: the clocks did not stop or a switch acknowledge did not fall */
#define ARP_PMU_ERR_ABANDONED (-9)
#define ARP_PMU_ERR_WORLD   (-10) /* the call needs the secure view */
#define ARP_PMU_ERR_LOCKED  (-11) /* the attributes are locked: the write had no effect */

/* World of an instance's accessors (PPROT[1]) */
#define ARP_PMU_SECURE    0u
#define ARP_PMU_NONSECURE 1u

typedef int (*arp_pmu_read32_fn)(void *ctx, uint32_t offset, uint32_t *value);
typedef int (*arp_pmu_write32_fn)(void *ctx, uint32_t offset, uint32_t value);

/* One instance of the block in one world. Fill read32, write32, ctx and world, then call
 * arp_pmu_init(). */
typedef struct {
  arp_pmu_read32_fn  read32;
  arp_pmu_write32_fn write32;
  void              *ctx;     /* passed to the accessors unchanged */
  unsigned           world;   /* ARP_PMU_SECURE or ARP_PMU_NONSECURE */
  /* Filled by arp_pmu_init() from CONFIG0 and CONFIG1 */
  unsigned num_pd;
  unsigned num_slot;
  unsigned num_clk;
  unsigned num_rst;
  unsigned num_pll;
  unsigned num_dvfs;
  unsigned num_sensor;
  unsigned num_bridge;
} arp_pmu_t;

/* Decoded PD_STATUS */
typedef struct {
  unsigned cur_mode;      /* ARP_MODE_*: settled mode */
  unsigned tgt_mode;      /* ARP_MODE_*: effective target */
  int      busy;          /* a transition is in progress */
  int      fault;         /* the domain is in FAULT */
  unsigned last_result;   /* ARP_RES_* of the last completed request */
  unsigned queue_level;   /* requests waiting in the domain's queue */
  int      clk_idle;      /* ON with every clock idle-gated */
  int      raised;        /* held ON by a child through the dependency matrix */
  int      parents_ready; /* every parent is ON */
  unsigned fault_step;    /* ARP_STEP_* that timed out */
  unsigned fault_code;    /* ARP_FLT_* */
} arp_pmu_pd_status_t;

/* Checks the identification register and reads the configuration. */
int arp_pmu_init(arp_pmu_t *pmu);

/* Queues a mode request (ARP_MODE_*) for domain pd. The domain's completion flags (PD_DONE,
 * PD_DENY, PD_FAULT bit pd) are cleared first, in the same ordered command stream, so that
 * arp_pmu_wait() sees only the outcome of this request. */
int arp_pmu_request(arp_pmu_t *pmu, unsigned pd, unsigned mode);

/* Polls domain pd's completion flags at most max_polls times. Returns ARP_PMU_OK (DONE),
 * ARP_PMU_ERR_DENIED, ARP_PMU_ERR_FAULT or ARP_PMU_ERR_TIMEOUT. The flag found is cleared. */
int arp_pmu_wait(arp_pmu_t *pmu, unsigned pd, uint32_t max_polls);

/* Requests a mode and waits for its completion (arp_pmu_request then arp_pmu_wait). */
int arp_pmu_set_mode(arp_pmu_t *pmu, unsigned pd, unsigned mode, uint32_t max_polls);

/* Reads and decodes PD_STATUS of domain pd. */
int arp_pmu_status(arp_pmu_t *pmu, unsigned pd, arp_pmu_pd_status_t *status);

/* Replaces the parent set of domain pd (bit p: domain p is a parent). A write that would create a
 * dependency cycle is refused by the block, with the table unchanged: ARP_PMU_ERR_CYCLE. */
int arp_pmu_set_parents(arp_pmu_t *pmu, unsigned pd, uint32_t parents);

/* Clears the FAULT of domain pd (the block then drives the domain to OFF) and polls at most
 * max_polls times for the clear's outcome: ARP_PMU_OK (OFF reached, PD_FCLR_DONE),
 * ARP_PMU_ERR_ABANDONED (abandoned: the clocks did not stop or a switch acknowledge did not
 * fall, FAULT kept: PD_FCLR_FAIL), ARP_PMU_ERR_DENIED (a device denied the entry owed first,
 * FAULT kept) or ARP_PMU_ERR_TIMEOUT. The flag found is cleared. */
int arp_pmu_clear_fault(arp_pmu_t *pmu, unsigned pd, uint32_t max_polls);

/* Interrupts of the instance's world (its bank of IRQ_RAW, IRQ_EN, IRQ_STATUS and its line): sets
 * IRQ_EN to mask (ARP_IRQ_* bits; in the non-secure view only ARP_IRQ_NS_SOURCES); reads
 * IRQ_STATUS; clears IRQ_RAW bits. */
int arp_pmu_irq_enable(arp_pmu_t *pmu, uint32_t mask);
int arp_pmu_irq_pending(arp_pmu_t *pmu, uint32_t *mask);
int arp_pmu_irq_clear(arp_pmu_t *pmu, uint32_t mask);

/* Device channel handshake timeout, aon_clk cycles (0 off), for every domain. */
int arp_pmu_set_devch_timeout(arp_pmu_t *pmu, uint32_t cycles);

/* Reads domain pd's timed-out slots (PD_TO_SLOT: ARP_PD_TO_SLOT_BIT / ARP_PD_TO_BRG_BIT) and
 * clears them and the domain's PD_DEVCH_TO bit. The handshakes themselves go on. */
int arp_pmu_devch_timeouts(arp_pmu_t *pmu, unsigned pd, uint32_t *slots);

/* Enables PLL p at a setting code and polls PLL_STATUS at most max_polls times until the PLL is
 * locked with its clocks back on it. ARP_PMU_ERR_PLL if it ends in its lock-error state. */
int arp_pmu_pll_enable(arp_pmu_t *pmu, unsigned p, unsigned setting, uint32_t max_polls);

/* Disables PLL p (its clocks move to the reference clock first). */
int arp_pmu_pll_disable(arp_pmu_t *pmu, unsigned p);

/* Writes operating point i of DVFS domain k. */
int arp_pmu_dvfs_set_point(arp_pmu_t *pmu, unsigned k, unsigned i, unsigned vcode,
                           unsigned pll_setting, unsigned div_m1);

/* Requests operating point opp of DVFS domain k and polls DVFS_EVT at most max_polls times for
 * done (ARP_PMU_OK) or fault (ARP_PMU_ERR_FAULT). An index the configuration lacks is refused
 * by the block with a bus error. */
int arp_pmu_dvfs_request(arp_pmu_t *pmu, unsigned k, unsigned opp, uint32_t max_polls);

/* Clears the FAULT of DVFS domain k. */
int arp_pmu_dvfs_clear_fault(arp_pmu_t *pmu, unsigned k);

/* Droop throttle of DVFS domain k: enables it (en nonzero) with a hold of hold_cycles aon_clk
 * cycles after the detector's input falls (0 to 65535), or disables it. */
int arp_pmu_droop_config(arp_pmu_t *pmu, unsigned k, unsigned en, uint32_t hold_cycles);

/* Reads the count of throttles started in DVFS domain k into *count. */
int arp_pmu_droop_count(arp_pmu_t *pmu, unsigned k, uint32_t *count);

/* Enables the sensors of mask with 2^k-sample averaging (k 0 to 7). */
int arp_pmu_thermal_enable(arp_pmu_t *pmu, uint32_t sensor_mask, unsigned k);

/* Reads TS_STATUS of sensor s. */
int arp_pmu_sensor_status(arp_pmu_t *pmu, unsigned s, uint32_t *status);

/* Starts the thermal emergency sequence (cannot be cancelled: ends in the thermal trip). */
int arp_pmu_thermal_trip(arp_pmu_t *pmu);

/* Security (secure view only). Sets the attributes: bit d of pd_ns makes power domain d
 * non-secure (with its clocks and reset domains), bit k of dvfs_ns DVFS domain k, bit p of pll_ns
 * PLL p; bits past the configuration are refused (ARP_PMU_ERR_ARG). Ignored by the block once
 * locked: the call then reads the attributes back and returns ARP_PMU_ERR_LOCKED if they differ. */
int arp_pmu_sec_set_attr(arp_pmu_t *pmu, uint32_t pd_ns, uint32_t dvfs_ns, uint32_t pll_ns);

/* Sets the write-once lock of the attributes (only a power-on reset clears it). */
int arp_pmu_sec_lock(arp_pmu_t *pmu);

/* Bus errors for non-secure reads and checked writes of secure registers: on (nonzero) or off. */
int arp_pmu_sec_set_err(arp_pmu_t *pmu, int on);

/* Reads and clears the violation record in one read of SEC_VIOL_POP (lossless): *info gets the
 * SEC_VIOL_INFO fields (address, write, valid), *count the SEC_VIOL_COUNT value. */
int arp_pmu_sec_violations(arp_pmu_t *pmu, uint32_t *info, uint32_t *count);

/* Wake-up timer. Reads the 64-bit timestamp (aon_clk cycles since reset) through the pair of the
 * view's world (the low word first: its read takes the snapshot of the high word). */
int arp_pmu_wkup_now(arp_pmu_t *pmu, uint64_t *ts);

/* Programs comparator j: disabled first, then the value, the interval (periodic only; 0 acts as
 * 1), the power-domain wake mask, and enabled one-shot (periodic 0) or periodic. A value at or
 * below the timestamp matches at once. Comparators past the configuration give a bus error. */
int arp_pmu_wkup_set(arp_pmu_t *pmu, unsigned j, uint64_t value, uint32_t interval,
                     uint32_t pd_mask, int periodic);

/* As arp_pmu_wkup_set() with the value `cycles` after the timestamp read now. */
int arp_pmu_wkup_after(arp_pmu_t *pmu, unsigned j, uint64_t cycles, uint32_t interval,
                       uint32_t pd_mask, int periodic);

/* Disables comparator j. */
int arp_pmu_wkup_disable(arp_pmu_t *pmu, unsigned j);

/* Reads comparator j's events (ARP_WK_EVT_*) into *evt and clears those read. */
int arp_pmu_wkup_events(arp_pmu_t *pmu, unsigned j, uint32_t *evt);
/* System power-state controller (secure view only). Writes row r of the state table: the
 * domains of mask take part, domain d with modes[d] (ARP_MODE_*, one entry per domain up to
 * num_pd), and the row wakes to wake_row. A row past the configuration's table is a bus error. */
int arp_pmu_sys_set_row(arp_pmu_t *pmu, unsigned r, uint32_t mask, const uint8_t *modes,
                        unsigned wake_row);

/* Moves the system to row r (every domain of the row at once); hold nonzero keeps the domains at
 * the row's modes afterwards. Completion: SYS_EVT MOVE_DONE (and PARTIAL), SYS interrupt. */
int arp_pmu_sys_move(arp_pmu_t *pmu, unsigned r, int hold);

/* Serves the sleep handshake: the sleep row, the wake inputs (SYS_WAKE_EN) and other wake
 * sources (SYS_WAKE_SRC), and whether a partial entry returns to the wake row at once. */
int arp_pmu_sys_sleep_config(arp_pmu_t *pmu, unsigned sleep_row, uint32_t wake_en,
                             uint32_t wake_src, int partial_back);

/* Reads SYS_STATUS into *status and SYS_PARTIAL into *partial. */
int arp_pmu_sys_status(arp_pmu_t *pmu, uint32_t *status, uint32_t *partial);

/* Debug power requests: reads DBG_REQ, DBG_ACK and DBG_EVT (bit d: domain d; a non-secure view
 * sees only its own domains' bits) and clears the DBG_EVT bits it returns. */
int arp_pmu_dbg_status(arp_pmu_t *pmu, uint32_t *req, uint32_t *ack, uint32_t *evt);

/* Transition trace buffer (secure view only). Starts recording from an empty buffer: records
 * of the types of type_en (bit t: type t, ARP_TR_TYPES_ALL for every type) and, for type 0, of
 * the domains of pd_mask; stop_when_full nonzero stops at a full buffer (else the ring wraps);
 * trig_types nonzero arms the trigger, which stops the trace trig_post records after the first
 * record of one of those types. The stop raises interrupt source TRACE (ARP_IRQ_TRACE). */
int arp_pmu_trace_start(arp_pmu_t *pmu, uint32_t type_en, uint32_t pd_mask, int stop_when_full,
                        uint32_t trig_types, uint32_t trig_post);

/* Ends the capture; the records already taken are still written. */
int arp_pmu_trace_stop(arp_pmu_t *pmu);

/* Reads TR_STATUS (ARP_TR_ST_*, write pointer in [31:16]), TR_LOST and TR_TRIG_POS. */
int arp_pmu_trace_status(arp_pmu_t *pmu, uint32_t *status, uint32_t *lost, uint32_t *trig_pos);

/* Reads n records from word first on (wrapping at the buffer's end) into recs. */
int arp_pmu_trace_read(arp_pmu_t *pmu, unsigned first, unsigned n, uint64_t *recs);

/* Reads the records held, oldest first, at most max of them (the newest max), into recs; *n is
 * the number read. Call it with the capture stopped, or records written meanwhile may be
 * overwritten under the read. */
int arp_pmu_trace_read_all(arp_pmu_t *pmu, uint64_t *recs, unsigned max, unsigned *n);

/* Statistics (secure view only): writes STATS_CTRL, counting enabled (en nonzero) and frozen (frz
 * nonzero) or not. The unit counts only once its clear walk after reset is done. */
int arp_pmu_stats_ctrl(arp_pmu_t *pmu, int en, int frz);

/* Statistics (secure view only): clears every domain's counters. */
int arp_pmu_stats_clear_all(arp_pmu_t *pmu);

/* Statistics: clears the counters of domain pd (a non-secure view reaches only its own domains'
 * blocks; another's is a bus error with SEC_CTRL.ERR_EN, else no effect). */
int arp_pmu_stats_clear(arp_pmu_t *pmu, unsigned pd);

/* Statistics: reads counter idx (ARP_ST_I_*) of domain pd: selects it, reads the low word (which
 * takes the snapshot) and then the high word. *value gets the count (48 bits for the
 * residencies, 32 for the others), *sat the saturation flag (the count stopped at its top). For a
 * set of counters that agree with one another, freeze first (arp_pmu_stats_ctrl). */
int arp_pmu_stats_read(arp_pmu_t *pmu, unsigned pd, unsigned idx, uint64_t *value, int *sat);

/* Full-queue stall bound (secure view only): a policy request waits at most `cycles` aon_clk
 * cycles (0 to ARP_QSTALL_LIMIT_MASK; 0: none) for room in a full queue, then is dropped. */
int arp_pmu_qstall_set(arp_pmu_t *pmu, uint32_t cycles);

/* Reads PD_QOVF (bit d: a request of domain d was dropped at the bound; a non-secure view sees
 * only its own domains' bits) into *pds and clears the bits it returns. */
int arp_pmu_qovf_take(arp_pmu_t *pmu, uint32_t *pds);

/* Clock frequency monitor m (p for PLL p, ARP_CLKMON_REF for the reference clock, which needs
 * the secure view and has no fallback). Disables the monitor, writes the window (aon_clk cycles,
 * up to ARP_CM_WIN_MASK), the limits (low <= high, up to ARP_CM_CNT_MASK) and the run (0 to 15),
 * then enables it with the fallback (a fault is a lock loss of the PLL) if fallback is nonzero. */
int arp_pmu_clkmon_setup(arp_pmu_t *pmu, unsigned m, uint32_t window, uint32_t low, uint32_t high,
                         unsigned run, int fallback);

/* Disables clock monitor m. */
int arp_pmu_clkmon_disable(arp_pmu_t *pmu, unsigned m);

/* Reads CM_STATUS of clock monitor m (ARP_CM_ST_* fields). */
int arp_pmu_clkmon_status(arp_pmu_t *pmu, unsigned m, uint32_t *status);

/* Reads clock monitor m's events (ARP_CM_EVT_*) into *evt and clears those read. */
int arp_pmu_clkmon_evt_take(arp_pmu_t *pmu, unsigned m, uint32_t *evt);

#endif /* ARP_PMU_DRV_H */
