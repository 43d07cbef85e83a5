/*
 * gys_c2c_drv.c: small driver of one Geyser-C2C instance (see gys_c2c_drv.h).
 */
#include "gys_c2c_drv.h"

#include <stddef.h>

#include "gys_c2c_regs.h"

int gys_read(gys_dev_t *dev, uint32_t offset, uint32_t *value) {
  return dev->hooks.read32(dev->hooks.ctx, offset, value) ? GYS_E_ACCESS : GYS_OK;
}

int gys_write(gys_dev_t *dev, uint32_t offset, uint32_t value) {
  return dev->hooks.write32(dev->hooks.ctx, offset, value) ? GYS_E_ACCESS : GYS_OK;
}

static void gys_delay(gys_dev_t *dev, uint32_t us) {
  if (dev->hooks.delay_us != NULL) {
    dev->hooks.delay_us(dev->hooks.ctx, us);
  }
}

/* Read-modify-write of the bits of mask. */
static int gys_update(gys_dev_t *dev, uint32_t offset, uint32_t mask, uint32_t bits) {
  uint32_t v;
  int rc = gys_read(dev, offset, &v);
  if (rc != GYS_OK) {
    return rc;
  }
  return gys_write(dev, offset, (v & ~mask) | (bits & mask));
}

int gys_init(gys_dev_t *dev, const gys_hooks_t *hooks) {
  uint32_t id;
  uint32_t c0;
  uint32_t c1;
  int rc;
  dev->hooks = *hooks;
  rc = gys_read(dev, GYS_ID, &id);
  if (rc != GYS_OK) {
    return rc;
  }
  if (GYS_GET(id, GYS_ID_MAGIC) != GYS_ID_MAGIC_VALUE) {
    return GYS_E_ID;
  }
  rc = gys_read(dev, GYS_CONFIG0, &c0);
  if (rc == GYS_OK) {
    rc = gys_read(dev, GYS_CONFIG1, &c1);
  }
  if (rc != GYS_OK) {
    return rc;
  }
  dev->num_lanes = (unsigned)GYS_GET(c0, GYS_CONFIG0_NUM_LANES);
  dev->num_vcs = (unsigned)GYS_GET(c0, GYS_CONFIG0_NUM_VCS);
  dev->trace_depth = 1u << GYS_GET(c0, GYS_CONFIG0_LOG2_TRACE);
  dev->num_counters = (unsigned)GYS_GET(c1, GYS_CONFIG1_NUM_COUNTERS);
  return GYS_OK;
}

int gys_tune_get(gys_dev_t *dev, gys_tune_t *t) {
  uint32_t v[7];
  static const uint32_t offs[7] = {GYS_REPLAY_TIMER, GYS_REPLAY_LIMIT, GYS_ACK_COAL,
                                   GYS_CREDIT_TIMER, GYS_PACK_FLUSH,   GYS_SKIP_INTERVAL,
                                   GYS_AM_INTERVAL};
  for (unsigned i = 0; i < 7u; i++) {
    int rc = gys_read(dev, offs[i], &v[i]);
    if (rc != GYS_OK) {
      return rc;
    }
  }
  t->replay_timer = (uint32_t)GYS_GET(v[0], GYS_REPLAY_TIMER_CYCLES);
  t->replay_limit = (uint32_t)GYS_GET(v[1], GYS_REPLAY_LIMIT_COUNT);
  t->ack_coal_count = (uint32_t)GYS_GET(v[2], GYS_ACK_COAL_COUNT);
  t->ack_coal_timer = (uint32_t)GYS_GET(v[2], GYS_ACK_COAL_TIMER);
  t->credit_timer = (uint32_t)GYS_GET(v[3], GYS_CREDIT_TIMER_CYCLES);
  t->pack_flush = (uint32_t)GYS_GET(v[4], GYS_PACK_FLUSH_CYCLES);
  t->skip_interval = (uint32_t)GYS_GET(v[5], GYS_SKIP_INTERVAL_BLOCKS);
  t->am_interval = (uint32_t)GYS_GET(v[6], GYS_AM_INTERVAL_BLOCKS);
  return GYS_OK;
}

int gys_tune_set(gys_dev_t *dev, const gys_tune_t *t) {
  int rc = gys_write(dev, GYS_REPLAY_TIMER, (uint32_t)GYS_SET(GYS_REPLAY_TIMER_CYCLES,
                                                               t->replay_timer));
  if (rc == GYS_OK) {
    rc = gys_write(dev, GYS_REPLAY_LIMIT, (uint32_t)GYS_SET(GYS_REPLAY_LIMIT_COUNT,
                                                             t->replay_limit));
  }
  if (rc == GYS_OK) {
    rc = gys_write(dev, GYS_ACK_COAL,
                   (uint32_t)(GYS_SET(GYS_ACK_COAL_COUNT, t->ack_coal_count) |
                              GYS_SET(GYS_ACK_COAL_TIMER, t->ack_coal_timer)));
  }
  if (rc == GYS_OK) {
    rc = gys_write(dev, GYS_CREDIT_TIMER, (uint32_t)GYS_SET(GYS_CREDIT_TIMER_CYCLES,
                                                             t->credit_timer));
  }
  if (rc == GYS_OK) {
    rc = gys_write(dev, GYS_PACK_FLUSH, (uint32_t)GYS_SET(GYS_PACK_FLUSH_CYCLES, t->pack_flush));
  }
  if (rc == GYS_OK) {
    rc = gys_write(dev, GYS_SKIP_INTERVAL, (uint32_t)GYS_SET(GYS_SKIP_INTERVAL_BLOCKS,
                                                              t->skip_interval));
  }
  if (rc == GYS_OK) {
    rc = gys_write(dev, GYS_AM_INTERVAL, (uint32_t)GYS_SET(GYS_AM_INTERVAL_BLOCKS,
                                                            t->am_interval));
  }
  return rc;
}

int gys_ts_table_set(gys_dev_t *dev, const uint8_t table[64], uint32_t period, int enable) {
  int rc = GYS_OK;
  for (unsigned t = 0; (t < GYS_TS_ENTRIES) && (rc == GYS_OK); t++) {
    rc = gys_write(dev, GYS_TS_TABLE(t), table[t]);
  }
  if (rc == GYS_OK) {
    rc = gys_write(dev, GYS_TS_CTRL,
                   (uint32_t)(GYS_SET(GYS_TS_CTRL_PERIOD, period) |
                              GYS_SET(GYS_TS_CTRL_EN, enable ? 1u : 0u)));
  }
  return rc;
}

int gys_apply(gys_dev_t *dev, unsigned max_polls) {
  uint32_t st;
  int rc = gys_write(dev, GYS_APPLY, GYS_APPLY_GO_MASK);
  for (unsigned n = 0; rc == GYS_OK; n++) {
    rc = gys_read(dev, GYS_APPLY_STATUS, &st);
    if (rc != GYS_OK) {
      break;
    }
    if (!GYS_GET(st, GYS_APPLY_STATUS_BUSY)) {
      return GYS_GET(st, GYS_APPLY_STATUS_IGNORED) ? GYS_E_IGNORED : GYS_OK;
    }
    if (n >= max_polls) {
      return GYS_E_TIMEOUT;
    }
  }
  return rc;
}

int gys_fec_set(gys_dev_t *dev, int request, unsigned unc_win, unsigned unc_thresh) {
  if (unc_win > (GYS_FEC_CTRL_UNC_WIN_MASK >> GYS_FEC_CTRL_UNC_WIN_SHIFT) ||
      unc_thresh > (GYS_FEC_CTRL_UNC_THRESH_MASK >> GYS_FEC_CTRL_UNC_THRESH_SHIFT)) {
    return GYS_E_ARG;
  }
  return gys_write(dev, GYS_FEC_CTRL,
                   (uint32_t)(GYS_SET(GYS_FEC_CTRL_REQ, request ? 1u : 0u) |
                              GYS_SET(GYS_FEC_CTRL_UNC_WIN, unc_win) |
                              GYS_SET(GYS_FEC_CTRL_UNC_THRESH, unc_thresh)));
}

int gys_fec_status(gys_dev_t *dev, unsigned *active, unsigned *offer, unsigned *far_offer) {
  uint32_t v;
  int rc = gys_read(dev, GYS_FEC_STATUS, &v);
  if (rc != GYS_OK) {
    return rc;
  }
  *active = (unsigned)GYS_GET(v, GYS_FEC_STATUS_ACTIVE);
  *offer = (unsigned)GYS_GET(v, GYS_FEC_STATUS_OFFER);
  *far_offer = (unsigned)GYS_GET(v, GYS_FEC_STATUS_FAR_OFFER);
  return GYS_OK;
}

int gys_rx_mode_set(gys_dev_t *dev, int cut_through) {
  return gys_write(dev, GYS_RX_CTRL,
                   (uint32_t)GYS_SET(GYS_RX_CTRL_CUT_THROUGH, cut_through ? 1u : 0u));
}

int gys_link_disable(gys_dev_t *dev, int disable) {
  return gys_update(dev, GYS_CONTROL, GYS_CONTROL_LINK_DISABLE_MASK,
                    disable ? GYS_CONTROL_LINK_DISABLE_MASK : 0u);
}

int gys_retrain(gys_dev_t *dev) {
  return gys_write(dev, GYS_CMD, GYS_CMD_SW_RETRAIN_MASK);
}

int gys_link_up(gys_dev_t *dev, unsigned max_polls, unsigned poll_us) {
  uint32_t ls;
  int rc = gys_link_disable(dev, 0);
  for (unsigned n = 0; rc == GYS_OK; n++) {
    rc = gys_read(dev, GYS_LINK_STATUS, &ls);
    if (rc != GYS_OK) {
      break;
    }
    if (GYS_GET(ls, GYS_LINK_STATUS_LANES_UP) && GYS_GET(ls, GYS_LINK_STATUS_INIT_DONE)) {
      return GYS_OK;
    }
    if (n >= max_polls) {
      return GYS_E_TIMEOUT;
    }
    gys_delay(dev, poll_us);
  }
  return rc;
}

int gys_status_read(gys_dev_t *dev, gys_status_t *st) {
  uint32_t v;
  int rc = gys_read(dev, GYS_LINK_STATUS, &v);
  if (rc != GYS_OK) {
    return rc;
  }
  st->train_state = (unsigned)GYS_GET(v, GYS_LINK_STATUS_TRAIN_STATE);
  st->lanes_up = (unsigned)GYS_GET(v, GYS_LINK_STATUS_LANES_UP);
  st->init_done = (unsigned)GYS_GET(v, GYS_LINK_STATUS_INIT_DONE);
  st->tx_width = (unsigned)GYS_GET(v, GYS_LINK_STATUS_TX_WIDTH);
  st->rx_width = (unsigned)GYS_GET(v, GYS_LINK_STATUS_RX_WIDTH);
  st->retrain_cause = (unsigned)GYS_GET(v, GYS_LINK_STATUS_RETRAIN_CAUSE);
  st->cut_through = (unsigned)GYS_GET(v, GYS_LINK_STATUS_CUT_THROUGH);
  rc = gys_read(dev, GYS_LANE_STATUS, &v);
  if (rc != GYS_OK) {
    return rc;
  }
  st->block_lock = (uint32_t)GYS_GET(v, GYS_LANE_STATUS_BLOCK_LOCK);
  rc = gys_read(dev, GYS_LANE_FAILED, &st->failed);
  if (rc == GYS_OK) {
    rc = gys_read(dev, GYS_LINK_STICKY, &st->sticky);
  }
  if (rc == GYS_OK) {
    rc = gys_read(dev, GYS_REPLAY_STATUS, &v);
  }
  if (rc != GYS_OK) {
    return rc;
  }
  st->replay_outstanding = (uint32_t)GYS_GET(v, GYS_REPLAY_STATUS_OUTSTANDING);
  st->rtt_last = (uint32_t)GYS_GET(v, GYS_REPLAY_STATUS_RTT);
  rc = gys_read(dev, GYS_FRAME_ERR, &st->frame_err);
  if (rc == GYS_OK) {
    rc = gys_read(dev, GYS_IRQ_ERR_RAW, &st->irq_err_raw);
  }
  if (rc == GYS_OK) {
    rc = gys_read(dev, GYS_IRQ_LINK_RAW, &st->irq_link_raw);
  }
  if (rc == GYS_OK) {
    rc = gys_read(dev, GYS_IRQ_DBG_RAW, &st->irq_dbg_raw);
  }
  return rc;
}

int gys_irq_enable(gys_dev_t *dev, uint32_t err, uint32_t link, uint32_t dbg) {
  int rc = gys_write(dev, GYS_IRQ_ERR_EN, err & GYS_IRQ_ERR_ALL);
  if (rc == GYS_OK) {
    rc = gys_write(dev, GYS_IRQ_LINK_EN, link & GYS_IRQ_LINK_ALL);
  }
  if (rc == GYS_OK) {
    rc = gys_write(dev, GYS_IRQ_DBG_EN, dbg & GYS_IRQ_DBG_ALL);
  }
  return rc;
}

int gys_irq_clear(gys_dev_t *dev, uint32_t err, uint32_t link, uint32_t dbg) {
  int rc = gys_write(dev, GYS_IRQ_ERR_RAW, err & GYS_IRQ_ERR_ALL);
  if (rc == GYS_OK) {
    rc = gys_write(dev, GYS_IRQ_LINK_RAW, link & GYS_IRQ_LINK_ALL);
  }
  if (rc == GYS_OK) {
    rc = gys_write(dev, GYS_IRQ_DBG_RAW, dbg & GYS_IRQ_DBG_ALL);
  }
  return rc;
}

int gys_counter_select(gys_dev_t *dev, unsigned counter, unsigned event_code, int enable) {
  if (counter >= dev->num_counters) {
    return GYS_E_ARG;
  }
  return gys_write(dev, GYS_CNT_SEL(counter),
                   (uint32_t)(GYS_SET(GYS_CNT_SEL_EVENT, event_code) |
                              GYS_SET(GYS_CNT_SEL_EN, enable ? 1u : 0u)));
}

int gys_counters_snapshot(gys_dev_t *dev) {
  return gys_write(dev, GYS_DBG_CMD, GYS_DBG_CMD_CNT_SNAPSHOT);
}

int gys_counter_read(gys_dev_t *dev, unsigned counter, uint64_t *value) {
  uint32_t lo;
  uint32_t hi;
  int rc;
  if (counter >= dev->num_counters) {
    return GYS_E_ARG;
  }
  rc = gys_read(dev, GYS_CNT_VAL_LO(counter), &lo);
  if (rc == GYS_OK) {
    rc = gys_read(dev, GYS_CNT_VAL_HI(counter), &hi);
  }
  if (rc == GYS_OK) {
    *value = ((uint64_t)(hi & 0xFFFFu) << 32) | lo;
  }
  return rc;
}

int gys_counters_clear(gys_dev_t *dev) {
  return gys_write(dev, GYS_DBG_CMD, GYS_DBG_CMD_CNT_CLEAR);
}

int gys_prbs_err_read_clear(gys_dev_t *dev, unsigned lane, uint32_t *count) {
  uint32_t v;
  int rc;
  if (lane > dev->num_lanes) {
    return GYS_E_ARG;
  }
  rc = gys_read(dev, GYS_PRBS_ERR_CNT(lane), &v);
  if (rc == GYS_OK) {
    *count = (uint32_t)GYS_GET(v, GYS_PRBS_ERR_CNT_COUNT);
    rc = gys_write(dev, GYS_PRBS_ERR_CNT(lane), 0u);
  }
  return rc;
}

int gys_trace_arm(gys_dev_t *dev, uint32_t pre, uint32_t post, uint32_t group_mask,
                  unsigned trig_code, unsigned trig_code_mask) {
  int rc;
  if ((pre + post) > dev->trace_depth) {
    return GYS_E_ARG;
  }
  rc = gys_write(dev, GYS_DBG_CMD, GYS_DBG_CMD_TRACE_STOP);
  if (rc == GYS_OK) {
    rc = gys_write(dev, GYS_TRACE_PRE, pre);
  }
  if (rc == GYS_OK) {
    rc = gys_write(dev, GYS_TRACE_POST, post);
  }
  if (rc == GYS_OK) {
    rc = gys_write(dev, GYS_TRACE_MASK, group_mask);
  }
  if (rc == GYS_OK) {
    rc = gys_write(dev, GYS_TRACE_TRIG,
                   (uint32_t)(GYS_SET(GYS_TRACE_TRIG_CODE, trig_code) |
                              GYS_SET(GYS_TRACE_TRIG_CODE_CMP, trig_code_mask) |
                              GYS_TRACE_TRIG_ON_CODE_MASK));
  }
  if (rc == GYS_OK) {
    rc = gys_write(dev, GYS_DBG_CMD, GYS_DBG_CMD_TRACE_ARM);
  }
  return rc;
}

int gys_trace_wait_done(gys_dev_t *dev, unsigned max_polls, unsigned poll_us,
                        uint32_t *entries_held) {
  uint32_t st;
  int rc = GYS_OK;
  for (unsigned n = 0; rc == GYS_OK; n++) {
    rc = gys_read(dev, GYS_TRACE_STATUS, &st);
    if (rc != GYS_OK) {
      break;
    }
    if (GYS_GET(st, GYS_TRACE_STATUS_STATE) == GYS_TRACE_STATE_DONE) {
      *entries_held = (uint32_t)GYS_GET(st, GYS_TRACE_STATUS_HELD);
      return GYS_OK;
    }
    if (n >= max_polls) {
      return GYS_E_TIMEOUT;
    }
    gys_delay(dev, poll_us);
  }
  return rc;
}

int gys_trace_drain(gys_dev_t *dev, uint64_t base, uint32_t size, unsigned burst,
                    unsigned max_polls, unsigned poll_us) {
  uint32_t st;
  int rc;
  if (((base & 0xFu) != 0u) || (size < 256u) || ((size & (size - 1u)) != 0u) ||
      (burst < 1u) || (burst > 16u)) {
    return GYS_E_ARG;
  }
  rc = gys_write(dev, GYS_DRAIN_BASE_LO, (uint32_t)(base & 0xFFFFFFF0u));
  if (rc == GYS_OK) {
    rc = gys_write(dev, GYS_DRAIN_BASE_HI, (uint32_t)((base >> 32) & 0xFFFFu));
  }
  if (rc == GYS_OK) {
    rc = gys_write(dev, GYS_DRAIN_SIZE, size & GYS_DRAIN_SIZE_BYTES_MASK);
  }
  if (rc == GYS_OK) {
    rc = gys_write(dev, GYS_DRAIN_CTRL, (uint32_t)GYS_SET(GYS_DRAIN_CTRL_BURST, burst));
  }
  if (rc == GYS_OK) {
    rc = gys_write(dev, GYS_DBG_CMD, GYS_DBG_CMD_DRAIN_START);
  }
  for (unsigned n = 0; rc == GYS_OK; n++) {
    rc = gys_read(dev, GYS_DRAIN_STATUS, &st);
    if (rc != GYS_OK) {
      break;
    }
    if (GYS_GET(st, GYS_DRAIN_STATUS_ERROR)) {
      return GYS_E_ACCESS;
    }
    if (GYS_GET(st, GYS_DRAIN_STATUS_DONE)) {
      return GYS_OK;
    }
    if (n >= max_polls) {
      return GYS_E_TIMEOUT;
    }
    gys_delay(dev, poll_us);
  }
  return rc;
}

int gys_remote_read(gys_dev_t *dev, uint32_t offset, uint32_t *value) {
  if ((offset >= GYS_REMOTE_SPAN) || ((offset & 3u) != 0u)) {
    return GYS_E_ARG;
  }
  return gys_read(dev, GYS_BLK_REMOTE + offset, value);
}

int gys_remote_write(gys_dev_t *dev, uint32_t offset, uint32_t value) {
  if ((offset >= GYS_REMOTE_SPAN) || ((offset & 3u) != 0u)) {
    return GYS_E_ARG;
  }
  return gys_write(dev, GYS_BLK_REMOTE + offset, value);
}
