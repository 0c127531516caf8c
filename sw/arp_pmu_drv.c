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

int arp_pmu_init(arp_pmu_t *pmu) {
  uint32_t v;
  int rc;

  if ((pmu == NULL) || (pmu->read32 == NULL) || (pmu->write32 == NULL)) {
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
  status->last_result   = (unsigned)((v & ARP_PD_ST_RESULT_MASK) >> ARP_PD_ST_RESULT_SHIFT);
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
  rc = wr(pmu, ARP_PD_ADDR(pd, ARP_PD_FAULT_CLR), 1u);
  if (rc != ARP_PMU_OK) {
    return rc;
  }
  for (n = 0u; n < max_polls; n++) {
    rc = rd(pmu, ARP_PD_ADDR(pd, ARP_PD_STATUS), &v);
    if (rc != ARP_PMU_OK) {
      return rc;
    }
    if ((v & ARP_PD_ST_FAULT) == 0u) {
      return ARP_PMU_OK;
    }
  }
  return ARP_PMU_ERR_TIMEOUT;
}
