/*
 * gys_c2c_drv.h: small driver of one Geyser-C2C instance.
 *
 * The integrator provides the register access hook (32-bit read and write at a byte offset of
 * the instance's APB space, returning nonzero when the access ended in PSLVERR) and a delay
 * hook used between status polls. Every function returns GYS_OK or a negative GYS_E_* code.
 * Register names and fields: gys_c2c_regs.h and doc/registers.rst.
 */
#ifndef GYS_C2C_DRV_H
#define GYS_C2C_DRV_H

#include <stdint.h>

#define GYS_OK 0
#define GYS_E_ACCESS (-1)   /* the access hook reported PSLVERR */
#define GYS_E_TIMEOUT (-2)  /* a poll ran out */
#define GYS_E_ID (-3)       /* the ID register does not name a Geyser-C2C */
#define GYS_E_ARG (-4)      /* an argument is out of range for the configuration */
#define GYS_E_IGNORED (-5)  /* APPLY was ignored: an apply was still in progress */

typedef struct gys_hooks {
  int (*read32)(void *ctx, uint32_t offset, uint32_t *value);
  int (*write32)(void *ctx, uint32_t offset, uint32_t value);
  void (*delay_us)(void *ctx, uint32_t us);
  void *ctx;
} gys_hooks_t;

typedef struct gys_dev {
  gys_hooks_t hooks;
  unsigned num_lanes;
  unsigned num_vcs;
  unsigned num_counters;
  unsigned trace_depth;
} gys_dev_t;

typedef struct gys_status {
  unsigned train_state;
  unsigned lanes_up;
  unsigned init_done;
  unsigned tx_width;      /* log2 of the active lanes */
  unsigned rx_width;
  unsigned retrain_cause;
  unsigned cut_through;   /* receive mode in effect: 0 store-and-forward, 1 cut-through */
  uint32_t block_lock;    /* bit per physical lane */
  uint32_t failed;        /* failed-lane set */
  uint32_t sticky;        /* LINK_STICKY */
  uint32_t replay_outstanding;
  uint32_t rtt_last;
  uint32_t frame_err;     /* FRAME_ERR, bit per VC */
  uint32_t irq_err_raw;
  uint32_t irq_link_raw;
  uint32_t irq_dbg_raw;
} gys_status_t;

/* Tuning values written to the shadows by gys_tune_set; gys_apply makes them take effect. */
typedef struct gys_tune {
  uint32_t replay_timer;
  uint32_t replay_limit;
  uint32_t ack_coal_count;
  uint32_t ack_coal_timer;
  uint32_t credit_timer;
  uint32_t pack_flush;
  uint32_t skip_interval;
  uint32_t am_interval;   /* takes effect at the next link reset */
} gys_tune_t;

/* Access hook wrappers. */
int gys_read(gys_dev_t *dev, uint32_t offset, uint32_t *value);
int gys_write(gys_dev_t *dev, uint32_t offset, uint32_t value);

/* Checks the ID and reads the configuration. */
int gys_init(gys_dev_t *dev, const gys_hooks_t *hooks);

/* Shadows and APPLY. */
int gys_tune_get(gys_dev_t *dev, gys_tune_t *t);
int gys_tune_set(gys_dev_t *dev, const gys_tune_t *t);
int gys_ts_table_set(gys_dev_t *dev, const uint8_t table[64], uint32_t period, int enable);
int gys_apply(gys_dev_t *dev, unsigned max_polls);

/* FEC: the offer (takes effect at the next link reset) and the uncorrectable-flit interrupt
 * threshold per window of 2^unc_win lane cycles (0: off), written to FEC_CTRL's shadow; gys_apply
 * makes them take effect. The mode of the current link and both offers from FEC_STATUS. */
int gys_fec_set(gys_dev_t *dev, int request, unsigned unc_win, unsigned unc_thresh);
int gys_fec_status(gys_dev_t *dev, unsigned *active, unsigned *offer, unsigned *far_offer);

/* Receive mode: cut-through (nonzero) or store-and-forward, written to RX_CTRL's shadow;
 * gys_apply and then the next link reset make it take effect (a retrain is no link reset;
 * gys_link_disable(dev, 1) then gys_link_up gives one). The mode in effect is
 * gys_status_t.cut_through. */
int gys_rx_mode_set(gys_dev_t *dev, int cut_through);

/* Link control. */
int gys_link_up(gys_dev_t *dev, unsigned max_polls, unsigned poll_us);
int gys_link_disable(gys_dev_t *dev, int disable);
int gys_retrain(gys_dev_t *dev);
int gys_status_read(gys_dev_t *dev, gys_status_t *st);
int gys_irq_enable(gys_dev_t *dev, uint32_t err, uint32_t link, uint32_t dbg);
int gys_irq_clear(gys_dev_t *dev, uint32_t err, uint32_t link, uint32_t dbg);

/* Event counters (gys_dbg): select, snapshot and read, clear. */
int gys_counter_select(gys_dev_t *dev, unsigned counter, unsigned event_code, int enable);
int gys_counters_snapshot(gys_dev_t *dev);
int gys_counter_read(gys_dev_t *dev, unsigned counter, uint64_t *value);
int gys_counters_clear(gys_dev_t *dev);
int gys_prbs_err_read_clear(gys_dev_t *dev, unsigned lane, uint32_t *count);

/* Trace (gys_dbg): arm with a code trigger, wait for it to finish, drain it to memory. */
int gys_trace_arm(gys_dev_t *dev, uint32_t pre, uint32_t post, uint32_t group_mask,
                  unsigned trig_code, unsigned trig_code_mask);
int gys_trace_wait_done(gys_dev_t *dev, unsigned max_polls, unsigned poll_us,
                        uint32_t *entries_held);
int gys_trace_drain(gys_dev_t *dev, uint64_t base, uint32_t size, unsigned burst,
                    unsigned max_polls, unsigned poll_us);

/* Remote access: the far end's register at offset (0..0x7FFF) through the REMOTE window. */
int gys_remote_read(gys_dev_t *dev, uint32_t offset, uint32_t *value);
int gys_remote_write(gys_dev_t *dev, uint32_t offset, uint32_t value);

#endif /* GYS_C2C_DRV_H */
