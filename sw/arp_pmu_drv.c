/*
 * Arroyo-PMU driver (see arp_pmu_drv.h).
 *
 * Ordering: every access, posted or not, travels one command FIFO inside the block, so the block
 * applies writes in program order and a read returns a value that reflects every earlier write.
 * The driver relies on that: it clears completion flags and then queues the request, and it
 * reads DEP_STATUS after a dependency write to learn that write's result.
 */
#include "arp_pmu_drv.h"

#include <stddef.h>

static int rd(const arp_pmu_t *pmu, uint32_t offset, uint32_t *value) {
  return (pmu->read32(pmu->ctx, offset, value) == 0) ? ARP_PMU_OK : ARP_PMU_ERR_BUS;
}

static int wr(const arp_pmu_t *pmu, uint32_t offset, uint32_t value) {
  return (pmu->write32(pmu->ctx, offset, value) == 0) ? ARP_PMU_OK : ARP_PMU_ERR_BUS;
}

static int pd_ok(const arp_pmu_t *pmu, unsigned pd) {
  return (pmu != NULL) && (pmu->read32 != NULL) && (pmu->write32 != NULL) && (pd < pmu->num_pd);
}

/* The calls that reach only secure-only registers need the secure view */
static int secure_view(const arp_pmu_t *pmu) {
  return pmu->world == ARP_PMU_SECURE;
}

/* Interrupt bits of the instance's bank */
static uint32_t irq_bank_mask(const arp_pmu_t *pmu) {
  return secure_view(pmu) ? ARP_IRQ_ALL : ARP_IRQ_NS_SOURCES;
}

int arp_pmu_init(arp_pmu_t *pmu) {
  uint32_t v;
  int rc;

  if ((pmu == NULL) || (pmu->read32 == NULL) || (pmu->write32 == NULL) ||
      ((pmu->world != ARP_PMU_SECURE) && (pmu->world != ARP_PMU_NONSECURE))) {
    return ARP_PMU_ERR_ARG;
  }
  pmu->num_pd = 0u;
  rc = rd(pmu, ARP_REG_ID, &v);
  if (rc != ARP_PMU_OK) {
    return rc;
  }
  if (v != ARP_ID_VALUE) {
    return ARP_PMU_ERR_ID;
  }
  rc = rd(pmu, ARP_REG_CONFIG0, &v);
  if (rc != ARP_PMU_OK) {
    return rc;
  }
  pmu->num_pd   = (unsigned)((v & ARP_CONFIG0_NUM_PD_MASK) >> ARP_CONFIG0_NUM_PD_SHIFT);
  pmu->num_slot = (unsigned)((v & ARP_CONFIG0_NUM_SLOT_MASK) >> ARP_CONFIG0_NUM_SLOT_SHIFT);
  pmu->num_clk  = (unsigned)((v & ARP_CONFIG0_NUM_CLK_MASK) >> ARP_CONFIG0_NUM_CLK_SHIFT);
  pmu->num_rst  = (unsigned)((v & ARP_CONFIG0_NUM_RST_MASK) >> ARP_CONFIG0_NUM_RST_SHIFT);
  if ((pmu->num_pd == 0u) || (pmu->num_pd > ARP_MAX_PD)) {
    pmu->num_pd = 0u;
    return ARP_PMU_ERR_ID;
  }
  rc = rd(pmu, ARP_REG_CONFIG1, &v);
  if (rc != ARP_PMU_OK) {
    pmu->num_pd = 0u;
    return rc;
  }
  pmu->num_pll    = (unsigned)((v & ARP_CONFIG1_NUM_PLL_MASK) >> ARP_CONFIG1_NUM_PLL_SHIFT);
  pmu->num_dvfs   = (unsigned)((v & ARP_CONFIG1_NUM_DVFS_MASK) >> ARP_CONFIG1_NUM_DVFS_SHIFT);
  pmu->num_sensor = (unsigned)((v & ARP_CONFIG1_NUM_SENSOR_MASK) >> ARP_CONFIG1_NUM_SENSOR_SHIFT);
  pmu->num_bridge = (unsigned)((v & ARP_CONFIG1_NUM_BRIDGE_MASK) >> ARP_CONFIG1_NUM_BRIDGE_SHIFT);
  return ARP_PMU_OK;
}

int arp_pmu_request(arp_pmu_t *pmu, unsigned pd, unsigned mode) {
  const uint32_t bit = 1u << pd;
  int rc;

  if (!pd_ok(pmu, pd) || (mode > ARP_MODE_ON)) {
    return ARP_PMU_ERR_ARG;
  }
  /* Clear this domain's completion flags; the request below is applied after these clears. */
  rc = wr(pmu, ARP_REG_PD_DONE, bit);
  if (rc == ARP_PMU_OK) {
    rc = wr(pmu, ARP_REG_PD_DENY, bit);
  }
  if (rc == ARP_PMU_OK) {
    rc = wr(pmu, ARP_REG_PD_FAULT, bit);
  }
  if (rc == ARP_PMU_OK) {
    rc = wr(pmu, ARP_PD_ADDR(pd, ARP_PD_REQ), (uint32_t)mode);
  }
  return rc;
}

int arp_pmu_wait(arp_pmu_t *pmu, unsigned pd, uint32_t max_polls) {
  const uint32_t bit = 1u << pd;
  uint32_t n;
  uint32_t v;
  int rc;

  if (!pd_ok(pmu, pd)) {
    return ARP_PMU_ERR_ARG;
  }
  for (n = 0u; n < max_polls; n++) {
    rc = rd(pmu, ARP_REG_PD_FAULT, &v);
    if (rc != ARP_PMU_OK) {
      return rc;
    }
    if ((v & bit) != 0u) {
      (void)wr(pmu, ARP_REG_PD_FAULT, bit);
      return ARP_PMU_ERR_FAULT;
    }
    rc = rd(pmu, ARP_REG_PD_DENY, &v);
    if (rc != ARP_PMU_OK) {
      return rc;
    }
    if ((v & bit) != 0u) {
      (void)wr(pmu, ARP_REG_PD_DENY, bit);
      return ARP_PMU_ERR_DENIED;
    }
    rc = rd(pmu, ARP_REG_PD_DONE, &v);
    if (rc != ARP_PMU_OK) {
      return rc;
    }
    if ((v & bit) != 0u) {
      (void)wr(pmu, ARP_REG_PD_DONE, bit);
      return ARP_PMU_OK;
    }
  }
  return ARP_PMU_ERR_TIMEOUT;
}

int arp_pmu_set_mode(arp_pmu_t *pmu, unsigned pd, unsigned mode, uint32_t max_polls) {
  int rc = arp_pmu_request(pmu, pd, mode);

  if (rc != ARP_PMU_OK) {
    return rc;
  }
  return arp_pmu_wait(pmu, pd, max_polls);
}

int arp_pmu_status(arp_pmu_t *pmu, unsigned pd, arp_pmu_pd_status_t *status) {
  uint32_t v;
  int rc;

  if (!pd_ok(pmu, pd) || (status == NULL)) {
    return ARP_PMU_ERR_ARG;
  }
  rc = rd(pmu, ARP_PD_ADDR(pd, ARP_PD_STATUS), &v);
  if (rc != ARP_PMU_OK) {
    return rc;
  }
  status->cur_mode      = (unsigned)((v & ARP_PD_ST_CUR_MASK) >> ARP_PD_ST_CUR_SHIFT);
  status->tgt_mode      = (unsigned)((v & ARP_PD_ST_TGT_MASK) >> ARP_PD_ST_TGT_SHIFT);
  status->busy          = (v & ARP_PD_ST_BUSY) != 0u;
  status->fault         = (v & ARP_PD_ST_FAULT) != 0u;
  status->last_result   = (unsigned)((v & ARP_PD_ST_RESULT_MASK) >> ARP_PD_ST_RESULT_SHIFT) |
                          (((v & ARP_PD_ST_RESULT_HI) != 0u) ? 4u : 0u);
  status->queue_level   = (unsigned)((v & ARP_PD_ST_QLEVEL_MASK) >> ARP_PD_ST_QLEVEL_SHIFT);
  status->clk_idle      = (v & ARP_PD_ST_CLK_IDLE) != 0u;
  status->raised        = (v & ARP_PD_ST_RAISE) != 0u;
  status->parents_ready = (v & ARP_PD_ST_PARENTS_RDY) != 0u;
  status->fault_step    = (unsigned)((v & ARP_PD_ST_FSTEP_MASK) >> ARP_PD_ST_FSTEP_SHIFT);
  status->fault_code    = (unsigned)((v & ARP_PD_ST_FCODE_MASK) >> ARP_PD_ST_FCODE_SHIFT);
  return ARP_PMU_OK;
}

int arp_pmu_set_parents(arp_pmu_t *pmu, unsigned pd, uint32_t parents) {
  uint32_t valid_mask;
  uint32_t v;
  int rc;

  if (!pd_ok(pmu, pd)) {
    return ARP_PMU_ERR_ARG;
  }
  if (!secure_view(pmu)) {
    return ARP_PMU_ERR_WORLD; /* the dependency matrix is secure only */
  }
  valid_mask = (pmu->num_pd >= 32u) ? 0xFFFFFFFFu : ((1u << pmu->num_pd) - 1u);
  if ((parents & ~valid_mask) != 0u) {
    return ARP_PMU_ERR_ARG;
  }
  /* A checked write: the access completes only when the block has checked it, with a bus error
   * if refused. Systems that cannot report the bus error see the result in DEP_STATUS, which the
   * block updates before it completes the write. */
  rc = wr(pmu, ARP_PD_ADDR(pd, ARP_PD_DEP), parents);
  if (rc == ARP_PMU_ERR_BUS) {
    return ARP_PMU_ERR_CYCLE;
  }
  rc = rd(pmu, ARP_REG_DEP_STATUS, &v);
  if (rc != ARP_PMU_OK) {
    return rc;
  }
  return ((v & ARP_DEP_STATUS_REFUSED) != 0u) ? ARP_PMU_ERR_CYCLE : ARP_PMU_OK;
}

int arp_pmu_clear_fault(arp_pmu_t *pmu, unsigned pd, uint32_t max_polls) {
  uint32_t n;
  uint32_t v;
  int rc;

  if (!pd_ok(pmu, pd)) {
    return ARP_PMU_ERR_ARG;
  }
  /* Stale outcome flags of this domain are cleared first, so the one found below is this clear's */
  rc = wr(pmu, ARP_REG_PD_FCLR_DONE, 1u << pd);
  if (rc == ARP_PMU_OK) {
    rc = wr(pmu, ARP_REG_PD_FCLR_FAIL, 1u << pd);
  }
  if (rc == ARP_PMU_OK) {
    rc = wr(pmu, ARP_REG_PD_DENY, 1u << pd);
  }
  if (rc == ARP_PMU_OK) {
    rc = wr(pmu, ARP_PD_ADDR(pd, ARP_PD_FAULT_CLR), 1u);
  }
  if (rc != ARP_PMU_OK) {
    return rc;
  }
  /* Each outcome sets its per-domain flag (and interrupt source): reached OFF, or abandoned
   * because the domain's clocks did not stop or a switch acknowledge did not fall (FAULT kept:
   * PD_FCLR_FAIL); a denied device entry sets PD_DENY. */
  for (n = 0u; n < max_polls; n++) {
    rc = rd(pmu, ARP_REG_PD_FCLR_DONE, &v);
    if (rc != ARP_PMU_OK) {
      return rc;
    }
    if ((v & (1u << pd)) != 0u) {
      return wr(pmu, ARP_REG_PD_FCLR_DONE, 1u << pd);
    }
    rc = rd(pmu, ARP_REG_PD_FCLR_FAIL, &v);
    if (rc != ARP_PMU_OK) {
      return rc;
    }
    if ((v & (1u << pd)) != 0u) {
      rc = wr(pmu, ARP_REG_PD_FCLR_FAIL, 1u << pd);
      return (rc != ARP_PMU_OK) ? rc : ARP_PMU_ERR_ABANDONED;
    }
    rc = rd(pmu, ARP_REG_PD_DENY, &v);
    if (rc != ARP_PMU_OK) {
      return rc;
    }
    if ((v & (1u << pd)) != 0u) {
      rc = wr(pmu, ARP_REG_PD_DENY, 1u << pd);
      return (rc != ARP_PMU_OK) ? rc : ARP_PMU_ERR_DENIED;
    }
  }
  return ARP_PMU_ERR_TIMEOUT;
}

static int pmu_ok(const arp_pmu_t *pmu) {
  return (pmu != NULL) && (pmu->read32 != NULL) && (pmu->write32 != NULL) && (pmu->num_pd != 0u);
}

int arp_pmu_irq_enable(arp_pmu_t *pmu, uint32_t mask) {
  if (!pmu_ok(pmu) || ((mask & ~irq_bank_mask(pmu)) != 0u)) {
    return ARP_PMU_ERR_ARG;
  }
  return wr(pmu, ARP_REG_IRQ_EN, mask);
}

int arp_pmu_irq_pending(arp_pmu_t *pmu, uint32_t *mask) {
  if (!pmu_ok(pmu) || (mask == NULL)) {
    return ARP_PMU_ERR_ARG;
  }
  return rd(pmu, ARP_REG_IRQ_STATUS, mask);
}

int arp_pmu_irq_clear(arp_pmu_t *pmu, uint32_t mask) {
  if (!pmu_ok(pmu) || ((mask & ~irq_bank_mask(pmu)) != 0u)) {
    return ARP_PMU_ERR_ARG;
  }
  return wr(pmu, ARP_REG_IRQ_RAW, mask);
}

int arp_pmu_set_devch_timeout(arp_pmu_t *pmu, uint32_t cycles) {
  if (!pmu_ok(pmu) || ((cycles & ~ARP_DEVCH_TIMEOUT_MASK) != 0u)) {
    return ARP_PMU_ERR_ARG;
  }
  if (!secure_view(pmu)) {
    return ARP_PMU_ERR_WORLD;
  }
  return wr(pmu, ARP_REG_DEVCH_TIMEOUT, cycles);
}

int arp_pmu_devch_timeouts(arp_pmu_t *pmu, unsigned pd, uint32_t *slots) {
  int rc;

  if (!pd_ok(pmu, pd) || (slots == NULL)) {
    return ARP_PMU_ERR_ARG;
  }
  /* Clear the domain's summary bit first: a timeout after the read below sets it again. */
  rc = wr(pmu, ARP_REG_PD_DEVCH_TO, 1u << pd);
  if (rc == ARP_PMU_OK) {
    rc = rd(pmu, ARP_PD_ADDR(pd, ARP_PD_TO_SLOT), slots);
  }
  if ((rc == ARP_PMU_OK) && (*slots != 0u)) {
    rc = wr(pmu, ARP_PD_ADDR(pd, ARP_PD_TO_SLOT), *slots);
  }
  return rc;
}

int arp_pmu_pll_enable(arp_pmu_t *pmu, unsigned p, unsigned setting, uint32_t max_polls) {
  uint32_t n;
  uint32_t v;
  int rc;

  if (!pmu_ok(pmu) || (p >= pmu->num_pll) || (setting > 0xFFu)) {
    return ARP_PMU_ERR_ARG;
  }
  rc = wr(pmu, ARP_PLL_ADDR(p, ARP_PLL_CTRL),
          ARP_PLL_CTRL_EN | ((uint32_t)setting << ARP_PLL_CTRL_CFG_SHIFT));
  if (rc != ARP_PMU_OK) {
    return rc;
  }
  for (n = 0u; n < max_polls; n++) {
    rc = rd(pmu, ARP_PLL_ADDR(p, ARP_PLL_STATUS), &v);
    if (rc != ARP_PMU_OK) {
      return rc;
    }
    if ((v & ARP_PLL_ST_ERROR) != 0u) {
      return ARP_PMU_ERR_PLL;
    }
    if ((((v & ARP_PLL_ST_STATE_MASK) >> ARP_PLL_ST_STATE_SHIFT) == ARP_PLL_ST_LOCKED_S) &&
        ((v & ARP_PLL_ST_PENDING) == 0u) &&
        (((v & ARP_PLL_ST_CFG_MASK) >> ARP_PLL_ST_CFG_SHIFT) == setting)) {
      return ARP_PMU_OK;
    }
  }
  return ARP_PMU_ERR_TIMEOUT;
}

int arp_pmu_pll_disable(arp_pmu_t *pmu, unsigned p) {
  if (!pmu_ok(pmu) || (p >= pmu->num_pll)) {
    return ARP_PMU_ERR_ARG;
  }
  return wr(pmu, ARP_PLL_ADDR(p, ARP_PLL_CTRL), 0u);
}

int arp_pmu_dvfs_set_point(arp_pmu_t *pmu, unsigned k, unsigned i, unsigned vcode,
                           unsigned pll_setting, unsigned div_m1) {
  uint32_t v;

  if (!pmu_ok(pmu) || (k >= pmu->num_dvfs) || (i >= ARP_MAX_OPP) || (vcode > 0xFFu) ||
      (pll_setting > 0xFFu) || (div_m1 > 0xFu)) {
    return ARP_PMU_ERR_ARG;
  }
  v = ((uint32_t)vcode << ARP_OPP_VCODE_SHIFT) | ((uint32_t)pll_setting << ARP_OPP_PLL_SHIFT) |
      ((uint32_t)div_m1 << ARP_OPP_DIV_SHIFT);
  return wr(pmu, ARP_DVFS_OPP_ADDR(k, i), v);
}

int arp_pmu_dvfs_request(arp_pmu_t *pmu, unsigned k, unsigned opp, uint32_t max_polls) {
  const uint32_t evt = ARP_DVFS_EVT_DONE | ARP_DVFS_EVT_FAULT;
  uint32_t n;
  uint32_t v;
  int rc;

  if (!pmu_ok(pmu) || (k >= pmu->num_dvfs) || (opp >= ARP_MAX_OPP)) {
    return ARP_PMU_ERR_ARG;
  }
  /* Clear the domain's events; the request below is applied after the clear. */
  rc = wr(pmu, ARP_DVFS_ADDR(k, ARP_DVFS_EVT), evt);
  if (rc == ARP_PMU_OK) {
    rc = wr(pmu, ARP_DVFS_ADDR(k, ARP_DVFS_REQ), (uint32_t)opp);
  }
  if (rc != ARP_PMU_OK) {
    return rc;
  }
  for (n = 0u; n < max_polls; n++) {
    rc = rd(pmu, ARP_DVFS_ADDR(k, ARP_DVFS_EVT), &v);
    if (rc != ARP_PMU_OK) {
      return rc;
    }
    if ((v & ARP_DVFS_EVT_FAULT) != 0u) {
      (void)wr(pmu, ARP_DVFS_ADDR(k, ARP_DVFS_EVT), ARP_DVFS_EVT_FAULT);
      return ARP_PMU_ERR_FAULT;
    }
    if ((v & ARP_DVFS_EVT_DONE) != 0u) {
      (void)wr(pmu, ARP_DVFS_ADDR(k, ARP_DVFS_EVT), ARP_DVFS_EVT_DONE);
      return ARP_PMU_OK;
    }
  }
  return ARP_PMU_ERR_TIMEOUT;
}

int arp_pmu_dvfs_clear_fault(arp_pmu_t *pmu, unsigned k) {
  if (!pmu_ok(pmu) || (k >= pmu->num_dvfs)) {
    return ARP_PMU_ERR_ARG;
  }
  return wr(pmu, ARP_DVFS_ADDR(k, ARP_DVFS_CMD), 1u);
}

int arp_pmu_droop_config(arp_pmu_t *pmu, unsigned k, unsigned en, uint32_t hold_cycles) {
  uint32_t v;

  if (!pmu_ok(pmu) || (k >= pmu->num_dvfs) || (hold_cycles > 0xFFFFu)) {
    return ARP_PMU_ERR_ARG;
  }
  v = (hold_cycles << ARP_DVFS_DROOP_HOLD_SHIFT) | ((en != 0u) ? ARP_DVFS_DROOP_EN : 0u);
  return wr(pmu, ARP_DVFS_ADDR(k, ARP_DVFS_DROOP), v);
}

int arp_pmu_droop_count(arp_pmu_t *pmu, unsigned k, uint32_t *count) {
  if (!pmu_ok(pmu) || (k >= pmu->num_dvfs) || (count == 0)) {
    return ARP_PMU_ERR_ARG;
  }
  return rd(pmu, ARP_DVFS_ADDR(k, ARP_DVFS_DROOP_CNT), count);
}

int arp_pmu_thermal_enable(arp_pmu_t *pmu, uint32_t sensor_mask, unsigned k) {
  uint32_t valid_mask;

  if (!pmu_ok(pmu) || (k > 7u)) {
    return ARP_PMU_ERR_ARG;
  }
  if (!secure_view(pmu)) {
    return ARP_PMU_ERR_WORLD; /* the thermal manager is secure only */
  }
  valid_mask = (1u << pmu->num_sensor) - 1u;
  if ((sensor_mask & ~valid_mask) != 0u) {
    return ARP_PMU_ERR_ARG;
  }
  return wr(pmu, ARP_TH_ADDR(ARP_TH_CTRL), sensor_mask | ((uint32_t)k << ARP_TH_CTRL_K_SHIFT));
}

int arp_pmu_sensor_status(arp_pmu_t *pmu, unsigned s, uint32_t *status) {
  if (!pmu_ok(pmu) || (s >= pmu->num_sensor) || (status == NULL)) {
    return ARP_PMU_ERR_ARG;
  }
  if (!secure_view(pmu)) {
    return ARP_PMU_ERR_WORLD;
  }
  return rd(pmu, ARP_TS_ADDR(s, ARP_TS_STATUS), status);
}

int arp_pmu_thermal_trip(arp_pmu_t *pmu) {
  if (!pmu_ok(pmu)) {
    return ARP_PMU_ERR_ARG;
  }
  if (!secure_view(pmu)) {
    return ARP_PMU_ERR_WORLD;
  }
  return wr(pmu, ARP_TH_ADDR(ARP_TH_TRIG), ARP_TH_TRIG_KEY);
}

static uint32_t count_mask(unsigned n) {
  return (n >= 32u) ? 0xFFFFFFFFu : ((1u << n) - 1u);
}

int arp_pmu_sec_set_attr(arp_pmu_t *pmu, uint32_t pd_ns, uint32_t dvfs_ns, uint32_t pll_ns) {
  uint32_t v;
  int rc;

  if (!pmu_ok(pmu) || ((pd_ns & ~count_mask(pmu->num_pd)) != 0u) ||
      ((dvfs_ns & ~count_mask(pmu->num_dvfs)) != 0u) ||
      ((pll_ns & ~count_mask(pmu->num_pll)) != 0u)) {
    return ARP_PMU_ERR_ARG;
  }
  if (!secure_view(pmu)) {
    return ARP_PMU_ERR_WORLD;
  }
  rc = wr(pmu, ARP_SEC_ADDR(ARP_SEC_PD_NS), pd_ns);
  if (rc == ARP_PMU_OK) {
    rc = wr(pmu, ARP_SEC_ADDR(ARP_SEC_DVFS_NS), dvfs_ns);
  }
  if (rc == ARP_PMU_OK) {
    rc = wr(pmu, ARP_SEC_ADDR(ARP_SEC_PLL_NS), pll_ns);
  }
  if (rc != ARP_PMU_OK) {
    return rc;
  }
  /* The writes are posted and ignored while the lock is set: read back behind them */
  rc = rd(pmu, ARP_SEC_ADDR(ARP_SEC_PD_NS), &v);
  if ((rc == ARP_PMU_OK) && (v != pd_ns)) {
    return ARP_PMU_ERR_LOCKED;
  }
  if (rc == ARP_PMU_OK) {
    rc = rd(pmu, ARP_SEC_ADDR(ARP_SEC_DVFS_NS), &v);
  }
  if ((rc == ARP_PMU_OK) && (v != dvfs_ns)) {
    return ARP_PMU_ERR_LOCKED;
  }
  if (rc == ARP_PMU_OK) {
    rc = rd(pmu, ARP_SEC_ADDR(ARP_SEC_PLL_NS), &v);
  }
  if ((rc == ARP_PMU_OK) && (v != pll_ns)) {
    return ARP_PMU_ERR_LOCKED;
  }
  return rc;
}

int arp_pmu_sec_lock(arp_pmu_t *pmu) {
  if (!pmu_ok(pmu)) {
    return ARP_PMU_ERR_ARG;
  }
  if (!secure_view(pmu)) {
    return ARP_PMU_ERR_WORLD;
  }
  return wr(pmu, ARP_SEC_ADDR(ARP_SEC_LOCK), ARP_SEC_LOCK_LOCKED);
}

int arp_pmu_sec_set_err(arp_pmu_t *pmu, int on) {
  if (!pmu_ok(pmu)) {
    return ARP_PMU_ERR_ARG;
  }
  if (!secure_view(pmu)) {
    return ARP_PMU_ERR_WORLD;
  }
  return wr(pmu, ARP_SEC_ADDR(ARP_SEC_CTRL), (on != 0) ? ARP_SEC_CTRL_ERR_EN : 0u);
}

int arp_pmu_sec_violations(arp_pmu_t *pmu, uint32_t *info, uint32_t *count) {
  int rc;
  uint32_t pop = 0u;

  if (!pmu_ok(pmu) || (info == NULL) || (count == NULL)) {
    return ARP_PMU_ERR_ARG;
  }
  if (!secure_view(pmu)) {
    return ARP_PMU_ERR_WORLD;
  }
  /* One read returns the record and clears it in the same cycle: a violation is either in the
   * value returned or in the record after it. */
  rc = rd(pmu, ARP_SEC_ADDR(ARP_SEC_VIOL_POP), &pop);
  if (rc == ARP_PMU_OK) {
    *info = pop & (ARP_SEC_VIOL_INFO_ADDR_MASK | ARP_SEC_VIOL_INFO_WRITE |
                   ARP_SEC_VIOL_INFO_VALID);
    *count = (pop & ARP_SEC_VIOL_POP_CNT_MASK) >> ARP_SEC_VIOL_POP_CNT_SHIFT;
  }
  return rc;
}

int arp_pmu_sys_set_row(arp_pmu_t *pmu, unsigned r, uint32_t mask, const uint8_t *modes,
                        unsigned wake_row) {
  uint32_t mode_w[2] = {0u, 0u};
  unsigned d;
  int rc;

  if (!pmu_ok(pmu) || (modes == NULL) || (r >= ARP_MAX_SYS_ROW) ||
      (wake_row >= ARP_MAX_SYS_ROW)) {
    return ARP_PMU_ERR_ARG;
  }
  if (!secure_view(pmu)) {
    return ARP_PMU_ERR_WORLD;
  }
  for (d = 0u; d < pmu->num_pd; d++) {
    if (modes[d] > ARP_MODE_ON) {
      return ARP_PMU_ERR_ARG;
    }
    mode_w[d / 16u] |= (uint32_t)modes[d] << (2u * (d % 16u));
  }
  rc = wr(pmu, ARP_SYS_ROW_ADDR(r, ARP_SYS_ROW_MODE0), mode_w[0]);
  if ((rc == ARP_PMU_OK) && (pmu->num_pd > 16u)) {
    rc = wr(pmu, ARP_SYS_ROW_ADDR(r, ARP_SYS_ROW_MODE1), mode_w[1]);
  }
  if (rc == ARP_PMU_OK) {
    rc = wr(pmu, ARP_SYS_ROW_ADDR(r, ARP_SYS_ROW_MASK), mask);
  }
  if (rc == ARP_PMU_OK) {
    rc = wr(pmu, ARP_SYS_ROW_ADDR(r, ARP_SYS_ROW_CFG), (uint32_t)wake_row);
  }
  return rc;
}

int arp_pmu_sys_move(arp_pmu_t *pmu, unsigned r, int hold) {
  if (!pmu_ok(pmu) || (r >= ARP_MAX_SYS_ROW)) {
    return ARP_PMU_ERR_ARG;
  }
  if (!secure_view(pmu)) {
    return ARP_PMU_ERR_WORLD;
  }
  /* Clear the completion events first: the block applies the writes in order */
  if (wr(pmu, ARP_SYS_ADDR(ARP_SYS_EVT), ARP_SYS_EVT_MOVE_DONE | ARP_SYS_EVT_PARTIAL |
                                             ARP_SYS_EVT_CMD_ERR) != ARP_PMU_OK) {
    return ARP_PMU_ERR_BUS;
  }
  return wr(pmu, ARP_SYS_ADDR(ARP_SYS_CMD), (uint32_t)r | ((hold != 0) ? ARP_SYS_CMD_HOLD : 0u));
}

int arp_pmu_sys_sleep_config(arp_pmu_t *pmu, unsigned sleep_row, uint32_t wake_en,
                             uint32_t wake_src, int partial_back) {
  int rc;

  if (!pmu_ok(pmu) || (sleep_row >= ARP_MAX_SYS_ROW)) {
    return ARP_PMU_ERR_ARG;
  }
  if (!secure_view(pmu)) {
    return ARP_PMU_ERR_WORLD;
  }
  rc = wr(pmu, ARP_SYS_ADDR(ARP_SYS_WAKE_EN), wake_en);
  if (rc == ARP_PMU_OK) {
    rc = wr(pmu, ARP_SYS_ADDR(ARP_SYS_WAKE_SRC), wake_src);
  }
  if (rc == ARP_PMU_OK) {
    rc = wr(pmu, ARP_SYS_ADDR(ARP_SYS_CTRL),
            ARP_SYS_CTRL_SLEEP_EN | ((partial_back != 0) ? ARP_SYS_CTRL_PARTIAL_BACK : 0u) |
                ((uint32_t)sleep_row << ARP_SYS_CTRL_ROW_SHIFT));
  }
  return rc;
}

int arp_pmu_sys_status(arp_pmu_t *pmu, uint32_t *status, uint32_t *partial) {
  int rc;

  if (!pmu_ok(pmu) || (status == NULL) || (partial == NULL)) {
    return ARP_PMU_ERR_ARG;
  }
  if (!secure_view(pmu)) {
    return ARP_PMU_ERR_WORLD;
  }
  rc = rd(pmu, ARP_SYS_ADDR(ARP_SYS_STATUS), status);
  if (rc == ARP_PMU_OK) {
    rc = rd(pmu, ARP_SYS_ADDR(ARP_SYS_PARTIAL), partial);
  }
  return rc;
}

int arp_pmu_dbg_status(arp_pmu_t *pmu, uint32_t *req, uint32_t *ack, uint32_t *evt) {
  int rc;

  if (!pmu_ok(pmu) || (req == NULL) || (ack == NULL) || (evt == NULL)) {
    return ARP_PMU_ERR_ARG;
  }
  rc = rd(pmu, ARP_DBG_ADDR(ARP_DBG_REQ), req);
  if (rc == ARP_PMU_OK) {
    rc = rd(pmu, ARP_DBG_ADDR(ARP_DBG_ACK), ack);
  }
  if (rc == ARP_PMU_OK) {
    rc = rd(pmu, ARP_DBG_ADDR(ARP_DBG_EVT), evt);
  }
  if ((rc == ARP_PMU_OK) && (*evt != 0u)) {
    rc = wr(pmu, ARP_DBG_ADDR(ARP_DBG_EVT), *evt);
  }
  return rc;
}

int arp_pmu_wkup_now(arp_pmu_t *pmu, uint64_t *ts) {
  uint32_t lo = 0u;
  uint32_t hi = 0u;
  int      ns;
  int      rc;

  if (!pmu_ok(pmu) || (ts == NULL)) {
    return ARP_PMU_ERR_ARG;
  }
  ns = !secure_view(pmu);
  rc = rd(pmu, ARP_WKUP_ADDR(ns ? ARP_WK_TS_NS_LO : ARP_WK_TS_LO), &lo);
  if (rc == ARP_PMU_OK) {
    rc = rd(pmu, ARP_WKUP_ADDR(ns ? ARP_WK_TS_NS_HI : ARP_WK_TS_HI), &hi);
  }
  if (rc == ARP_PMU_OK) {
    *ts = ((uint64_t)hi << 32) | (uint64_t)lo;
  }
  return rc;
}

int arp_pmu_wkup_set(arp_pmu_t *pmu, unsigned j, uint64_t value, uint32_t interval,
                     uint32_t pd_mask, int periodic) {
  uint32_t ctrl;
  int      rc;

  if (!pmu_ok(pmu) || (j >= ARP_WKUP_MAX_CMP)) {
    return ARP_PMU_ERR_ARG;
  }
  if ((pmu->num_pd < 32u) && ((pd_mask >> pmu->num_pd) != 0u)) {
    return ARP_PMU_ERR_ARG;
  }
  /* Disabled while the two value words change, so that no match sees half a new value */
  rc = wr(pmu, ARP_WK_ADDR(j, ARP_WK_CTRL), 0u);
  if (rc == ARP_PMU_OK) {
    rc = wr(pmu, ARP_WK_ADDR(j, ARP_WK_VAL_LO), (uint32_t)value);
  }
  if (rc == ARP_PMU_OK) {
    rc = wr(pmu, ARP_WK_ADDR(j, ARP_WK_VAL_HI), (uint32_t)(value >> 32));
  }
  if (rc == ARP_PMU_OK) {
    rc = wr(pmu, ARP_WK_ADDR(j, ARP_WK_IVAL), interval);
  }
  if (rc == ARP_PMU_OK) {
    rc = wr(pmu, ARP_WK_ADDR(j, ARP_WK_MASK), pd_mask);
  }
  if (rc == ARP_PMU_OK) {
    rc = wr(pmu, ARP_WK_ADDR(j, ARP_WK_EVT), ARP_WK_EVT_MATCH | ARP_WK_EVT_LATE);
  }
  ctrl = ARP_WK_CTRL_EN | ((periodic != 0) ? ARP_WK_CTRL_PERIODIC : 0u);
  if (rc == ARP_PMU_OK) {
    rc = wr(pmu, ARP_WK_ADDR(j, ARP_WK_CTRL), ctrl);
  }
  return rc;
}

int arp_pmu_wkup_after(arp_pmu_t *pmu, unsigned j, uint64_t cycles, uint32_t interval,
                       uint32_t pd_mask, int periodic) {
  uint64_t now = 0u;
  int      rc;

  rc = arp_pmu_wkup_now(pmu, &now);
  if (rc == ARP_PMU_OK) {
    rc = arp_pmu_wkup_set(pmu, j, now + cycles, interval, pd_mask, periodic);
  }
  return rc;
}

int arp_pmu_wkup_disable(arp_pmu_t *pmu, unsigned j) {
  if (!pmu_ok(pmu) || (j >= ARP_WKUP_MAX_CMP)) {
    return ARP_PMU_ERR_ARG;
  }
  return wr(pmu, ARP_WK_ADDR(j, ARP_WK_CTRL), 0u);
}

int arp_pmu_wkup_events(arp_pmu_t *pmu, unsigned j, uint32_t *evt) {
  int rc;

  if (!pmu_ok(pmu) || (j >= ARP_WKUP_MAX_CMP) || (evt == NULL)) {
    return ARP_PMU_ERR_ARG;
  }
  rc = rd(pmu, ARP_WK_ADDR(j, ARP_WK_EVT), evt);
  if ((rc == ARP_PMU_OK) && (*evt != 0u)) {
    rc = wr(pmu, ARP_WK_ADDR(j, ARP_WK_EVT), *evt);
  }
  return rc;
}

/* ---------------------------------------------------------------------------------------------
 * Transition trace buffer (secure view only)
 * ------------------------------------------------------------------------------------------- */
int arp_pmu_trace_start(arp_pmu_t *pmu, uint32_t type_en, uint32_t pd_mask, int stop_when_full,
                        uint32_t trig_types, uint32_t trig_post) {
  uint32_t ctrl;
  int      rc;

  if (!pmu_ok(pmu)) {
    return ARP_PMU_ERR_ARG;
  }
  if (!secure_view(pmu)) {
    return ARP_PMU_ERR_WORLD;
  }
  if (((type_en | trig_types) & ~ARP_TR_TYPES_ALL) != 0u || (trig_post > 0xFFFFu)) {
    return ARP_PMU_ERR_ARG;
  }
  /* Capture off while the configuration changes, then a restart: pointers, flags, lost count
   * and trigger state from zero, the pending records dropped */
  rc = wr(pmu, ARP_TRACE_ADDR(ARP_TR_CTRL), 0u);
  if (rc == ARP_PMU_OK) {
    rc = wr(pmu, ARP_TRACE_ADDR(ARP_TR_TYPE_EN), type_en);
  }
  if (rc == ARP_PMU_OK) {
    rc = wr(pmu, ARP_TRACE_ADDR(ARP_TR_PD_MASK), pd_mask);
  }
  if (rc == ARP_PMU_OK) {
    rc = wr(pmu, ARP_TRACE_ADDR(ARP_TR_TRIG_TYPES), trig_types);
  }
  if (rc == ARP_PMU_OK) {
    rc = wr(pmu, ARP_TRACE_ADDR(ARP_TR_TRIG_POST), trig_post);
  }
  if (rc == ARP_PMU_OK) {
    rc = wr(pmu, ARP_TRACE_ADDR(ARP_TR_CMD), ARP_TR_CMD_RESTART);
  }
  ctrl = ARP_TR_CTRL_EN | ((stop_when_full != 0) ? ARP_TR_CTRL_STOP : 0u) |
         ((trig_types != 0u) ? ARP_TR_CTRL_TRIG_EN : 0u);
  if (rc == ARP_PMU_OK) {
    rc = wr(pmu, ARP_TRACE_ADDR(ARP_TR_CTRL), ctrl);
  }
  return rc;
}

int arp_pmu_trace_stop(arp_pmu_t *pmu) {
  if (!pmu_ok(pmu)) {
    return ARP_PMU_ERR_ARG;
  }
  if (!secure_view(pmu)) {
    return ARP_PMU_ERR_WORLD;
  }
  return wr(pmu, ARP_TRACE_ADDR(ARP_TR_CTRL), 0u);
}

int arp_pmu_trace_status(arp_pmu_t *pmu, uint32_t *status, uint32_t *lost, uint32_t *trig_pos) {
  int rc;

  if (!pmu_ok(pmu) || (status == NULL) || (lost == NULL) || (trig_pos == NULL)) {
    return ARP_PMU_ERR_ARG;
  }
  if (!secure_view(pmu)) {
    return ARP_PMU_ERR_WORLD;
  }
  rc = rd(pmu, ARP_TRACE_ADDR(ARP_TR_STATUS), status);
  if (rc == ARP_PMU_OK) {
    rc = rd(pmu, ARP_TRACE_ADDR(ARP_TR_LOST), lost);
  }
  if (rc == ARP_PMU_OK) {
    rc = rd(pmu, ARP_TRACE_ADDR(ARP_TR_TRIG_POS), trig_pos);
  }
  return rc;
}

int arp_pmu_trace_read(arp_pmu_t *pmu, unsigned first, unsigned n, uint64_t *recs) {
  uint32_t info = 0u;
  uint32_t lo = 0u;
  uint32_t hi = 0u;
  unsigned i;
  int      rc;

  if (!pmu_ok(pmu) || ((recs == NULL) && (n != 0u))) {
    return ARP_PMU_ERR_ARG;
  }
  if (!secure_view(pmu)) {
    return ARP_PMU_ERR_WORLD;
  }
  rc = rd(pmu, ARP_TRACE_ADDR(ARP_TR_INFO), &info);
  if ((rc == ARP_PMU_OK) && (first >= ARP_TR_INFO_DEPTH(info))) {
    rc = ARP_PMU_ERR_ARG;
  }
  /* Each TR_DATA_HI read moves the pointer on, modulo the depth, and fetches the next record */
  if (rc == ARP_PMU_OK) {
    rc = wr(pmu, ARP_TRACE_ADDR(ARP_TR_RPTR), first);
  }
  for (i = 0u; (rc == ARP_PMU_OK) && (i < n); i++) {
    rc = rd(pmu, ARP_TRACE_ADDR(ARP_TR_DATA_LO), &lo);
    if (rc == ARP_PMU_OK) {
      rc = rd(pmu, ARP_TRACE_ADDR(ARP_TR_DATA_HI), &hi);
    }
    if (rc == ARP_PMU_OK) {
      recs[i] = ((uint64_t)hi << 32) | (uint64_t)lo;
    }
  }
  return rc;
}

int arp_pmu_trace_read_all(arp_pmu_t *pmu, uint64_t *recs, unsigned max, unsigned *n) {
  uint32_t info = 0u;
  uint32_t st = 0u;
  unsigned depth;
  unsigned wptr;
  unsigned first;
  unsigned count;
  int      rc;

  if (!pmu_ok(pmu) || (n == NULL) || ((recs == NULL) && (max != 0u))) {
    return ARP_PMU_ERR_ARG;
  }
  if (!secure_view(pmu)) {
    return ARP_PMU_ERR_WORLD;
  }
  *n = 0u;
  rc = rd(pmu, ARP_TRACE_ADDR(ARP_TR_INFO), &info);
  if (rc == ARP_PMU_OK) {
    rc = rd(pmu, ARP_TRACE_ADDR(ARP_TR_STATUS), &st);
  }
  if (rc != ARP_PMU_OK) {
    return rc;
  }
  depth = ARP_TR_INFO_DEPTH(info);
  wptr  = (unsigned)(st >> ARP_TR_ST_WPTR_SHIFT);
  if ((depth == 0u) || (wptr >= depth)) {
    return ARP_PMU_ERR_ID; /* not the trace range this driver knows */
  }
  /* Once the ring wrapped (or filled in stop mode, the pointer back at 0) the oldest record is at
   * the write pointer and every word holds a record; before, words 0 to wptr - 1 */
  if ((st & (ARP_TR_ST_WRAP | ARP_TR_ST_STOP_FULL)) != 0u) {
    first = wptr;
    count = depth;
  } else {
    first = 0u;
    count = wptr;
  }
  if (count > max) {
    /* The newest max records */
    first = (first + (count - max)) % depth;
    count = max;
  }
  if (count == 0u) {
    return ARP_PMU_OK;
  }
  rc = arp_pmu_trace_read(pmu, first, count, recs);
  if (rc == ARP_PMU_OK) {
    *n = count;
  }
  return rc;
}
int arp_pmu_stats_ctrl(arp_pmu_t *pmu, int en, int frz) {
  if (!pmu_ok(pmu)) {
    return ARP_PMU_ERR_ARG;
  }
  if (!secure_view(pmu)) {
    return ARP_PMU_ERR_WORLD; /* the unit's globals are secure only */
  }
  /* The unit counts only once its clear walk after reset is done, so no wait is needed here */
  return wr(pmu, ARP_STATS_ADDR(ARP_STATS_CTRL),
            (en ? ARP_STATS_CTRL_EN : 0u) | (frz ? ARP_STATS_CTRL_FRZ : 0u));
}

int arp_pmu_stats_clear_all(arp_pmu_t *pmu) {
  if (!pmu_ok(pmu)) {
    return ARP_PMU_ERR_ARG;
  }
  if (!secure_view(pmu)) {
    return ARP_PMU_ERR_WORLD;
  }
  return wr(pmu, ARP_STATS_ADDR(ARP_STATS_CMD), 1u);
}

int arp_pmu_stats_clear(arp_pmu_t *pmu, unsigned pd) {
  if (!pd_ok(pmu, pd)) {
    return ARP_PMU_ERR_ARG;
  }
  return wr(pmu, ARP_ST_ADDR(pd, ARP_ST_CMD), 1u);
}

int arp_pmu_stats_read(arp_pmu_t *pmu, unsigned pd, unsigned idx, uint64_t *value, int *sat) {
  uint32_t lo = 0u;
  uint32_t hi = 0u;
  int      rc;

  if (!pd_ok(pmu, pd) || (idx > ARP_ST_I_LONG_DOWN) || (value == NULL) || (sat == NULL)) {
    return ARP_PMU_ERR_ARG;
  }
  rc = wr(pmu, ARP_ST_ADDR(pd, ARP_ST_SEL), idx);
  if (rc == ARP_PMU_OK) {
    rc = rd(pmu, ARP_ST_ADDR(pd, ARP_ST_LO), &lo);
  }
  if (rc == ARP_PMU_OK) {
    rc = rd(pmu, ARP_ST_ADDR(pd, ARP_ST_HI), &hi);
  }
  if (rc == ARP_PMU_OK) {
    *value = ((uint64_t)(hi & ARP_ST_HI_MASK) << 32) | (uint64_t)lo;
    *sat   = (hi & ARP_ST_HI_SAT) != 0u;
  }
  return rc;
}
int arp_pmu_qstall_set(arp_pmu_t *pmu, uint32_t cycles) {
  if (!pmu_ok(pmu) || (cycles > ARP_QSTALL_LIMIT_MASK)) {
    return ARP_PMU_ERR_ARG;
  }
  if (!secure_view(pmu)) {
    return ARP_PMU_ERR_WORLD;
  }
  return wr(pmu, ARP_REG_QSTALL_LIMIT, cycles);
}

int arp_pmu_qovf_take(arp_pmu_t *pmu, uint32_t *pds) {
  int rc;

  if (!pmu_ok(pmu) || (pds == NULL)) {
    return ARP_PMU_ERR_ARG;
  }
  rc = rd(pmu, ARP_REG_PD_QOVF, pds);
  if ((rc == ARP_PMU_OK) && (*pds != 0u)) {
    rc = wr(pmu, ARP_REG_PD_QOVF, *pds);
  }
  return rc;
}

/* A clock monitor of this configuration that the view may reach */
static int clkmon_check(const arp_pmu_t *pmu, unsigned m) {
  if (!pmu_ok(pmu) || ((m >= pmu->num_pll) && (m != ARP_CLKMON_REF))) {
    return ARP_PMU_ERR_ARG;
  }
  if ((m == ARP_CLKMON_REF) && !secure_view(pmu)) {
    return ARP_PMU_ERR_WORLD;
  }
  return ARP_PMU_OK;
}

int arp_pmu_clkmon_setup(arp_pmu_t *pmu, unsigned m, uint32_t window, uint32_t low, uint32_t high,
                         unsigned run, int fallback) {
  uint32_t ctrl;
  int rc;

  rc = clkmon_check(pmu, m);
  if (rc != ARP_PMU_OK) {
    return rc;
  }
  if ((window > ARP_CM_WIN_MASK) || (high > ARP_CM_CNT_MASK) || (low > high) || (run > 15u) ||
      ((m == ARP_CLKMON_REF) && (fallback != 0))) {
    return ARP_PMU_ERR_ARG;
  }
  /* Disabled first, so that the windows restart with the new settings */
  ctrl = ARP_CM_CTRL_EN | ((uint32_t)run << ARP_CM_CTRL_RUN_SHIFT) |
         ((fallback != 0) ? ARP_CM_CTRL_FB_EN : 0u);
  rc = wr(pmu, ARP_CM_ADDR(m, ARP_CM_CTRL), 0u);
  if (rc == ARP_PMU_OK) {
    rc = wr(pmu, ARP_CM_ADDR(m, ARP_CM_WIN), window);
  }
  if (rc == ARP_PMU_OK) {
    rc = wr(pmu, ARP_CM_ADDR(m, ARP_CM_LOW), low);
  }
  if (rc == ARP_PMU_OK) {
    rc = wr(pmu, ARP_CM_ADDR(m, ARP_CM_HIGH), high);
  }
  if (rc == ARP_PMU_OK) {
    rc = wr(pmu, ARP_CM_ADDR(m, ARP_CM_CTRL), ctrl);
  }
  return rc;
}

int arp_pmu_clkmon_disable(arp_pmu_t *pmu, unsigned m) {
  int rc;

  rc = clkmon_check(pmu, m);
  if (rc != ARP_PMU_OK) {
    return rc;
  }
  return wr(pmu, ARP_CM_ADDR(m, ARP_CM_CTRL), 0u);
}

int arp_pmu_clkmon_status(arp_pmu_t *pmu, unsigned m, uint32_t *status) {
  int rc;

  rc = clkmon_check(pmu, m);
  if ((rc == ARP_PMU_OK) && (status == NULL)) {
    rc = ARP_PMU_ERR_ARG;
  }
  if (rc != ARP_PMU_OK) {
    return rc;
  }
  return rd(pmu, ARP_CM_ADDR(m, ARP_CM_STATUS), status);
}

int arp_pmu_clkmon_evt_take(arp_pmu_t *pmu, unsigned m, uint32_t *evt) {
  int rc;

  rc = clkmon_check(pmu, m);
  if ((rc == ARP_PMU_OK) && (evt == NULL)) {
    rc = ARP_PMU_ERR_ARG;
  }
  if (rc != ARP_PMU_OK) {
    return rc;
  }
  rc = rd(pmu, ARP_CM_ADDR(m, ARP_CM_EVT), evt);
  if ((rc == ARP_PMU_OK) && (*evt != 0u)) {
    rc = wr(pmu, ARP_CM_ADDR(m, ARP_CM_EVT), *evt);
  }
  return rc;
}
