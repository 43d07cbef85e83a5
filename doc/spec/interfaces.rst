Unit interfaces
===============

Every port of every unit, as the RTL declares it. Common parameters: ``NUM_LANES`` (data lanes),
``NUM_PHY = NUM_LANES + 1``, ``NUM_VCS``, ``ROW_W = 64 * NUM_LANES``, ``ROW_BYTES = ROW_W / 8``,
``SLOTS_PER_ROW = ROW_W / 128``, ``ROWS_PER_FLIT = 2048 / ROW_W``. Types are from ``gys_pkg``.
Valid/ready pairs follow AXI rules: a transfer happens in a cycle where both are high; a source
holds valid and its payload until the transfer. Event outputs (``o_evt_*``) are single-cycle
pulses, one per event, in the unit's clock.

Domains: core (``i_clk`` = ``i_clk_core``) for gys_tx_qos, gys_flit_pack, gys_credit,
gys_rx_buf, gys_sb; lane (``i_clk`` = ``i_clk_lane``) for gys_replay, gys_rx_check, gys_mlane,
gys_train, gys_fec and the transmit side of gys_pcs. Each unit's ``i_rst_n`` is the synchronized
reset of its domain; units of the link layer get the link reset instead (protocol page).

Rows between gys_replay, gys_mlane and gys_rx_check pass gys_fec (ports: FEC page): its encoder
sits between gys_replay's row output and gys_mlane's transmit rows, its decoder between
gys_mlane's receive rows and gys_rx_check's row input, and gives gys_rx_check its verdicts
(``i_vrd_*``). With the FEC mode off it passes the rows unchanged with no register, so the
ports below then meet as if connected directly; the mode is gys_train's ``o_fec_mode``.

gys_tx_qos (core)
-----------------

.. code-block:: systemverilog

   module gys_tx_qos #(
     parameter int unsigned NUM_VCS = 8,
     parameter int unsigned ROW_W = 512
   ) (
     // Clock and reset
     input  logic                                          i_clk,
     input  logic                                          i_rst_n,
     // Fabric ingress: AXI4-Stream slave per VC
     input  logic [NUM_VCS-1:0]                            i_s_tvalid,
     output logic [NUM_VCS-1:0]                            o_s_tready,
     input  logic [NUM_VCS-1:0][ROW_W-1:0]                 i_s_tdata,
     input  logic [NUM_VCS-1:0][ROW_W/8-1:0]               i_s_tkeep,
     input  logic [NUM_VCS-1:0]                            i_s_tlast,
     input  logic [NUM_VCS-1:0]                            i_s_tuser,
     // Tuning values
     input  gys_pkg::qos_cfg_t                             i_cfg,
     // Credit: available slots per VC, and consumption at each grant
     input  gys_pkg::credit_t [NUM_VCS-1:0]                i_credit_avail,
     output logic [NUM_VCS-1:0]                            o_credit_consume,
     output logic [NUM_VCS-1:0][gys_pkg::MSG_SLOTS_W-1:0]  o_credit_consume_slots,
     // Messages to gys_flit_pack: two ports, port 0 first in order
     output logic [1:0]                                    o_msg_valid,
     input  logic                                          i_msg_ready,
     output gys_pkg::vc_t [1:0]                            o_msg_vc,
     output logic [1:0][gys_pkg::MSG_SLOTS_W-1:0]          o_msg_slots,
     output logic [1:0]                                    o_msg_poison,
     output logic [1:0][gys_pkg::MSG_MAX_SLOTS*gys_pkg::SLOT_W-1:0] o_msg_data,
     // Error injection: poison the next message of each VC pulsed
     input  logic [NUM_VCS-1:0]                            i_inj_poison,
     output logic [NUM_VCS-1:0]                            o_evt_inj_poison,
     // Status and events
     input  logic [NUM_VCS-1:0]                            i_frame_err_clr,
     output logic [NUM_VCS-1:0]                            o_frame_err_sticky,
     output logic [NUM_VCS-1:0]                            o_evt_msg,
     output logic [NUM_VCS-1:0][gys_pkg::MSG_SLOTS_W-1:0]  o_evt_msg_slots,
     output logic [NUM_VCS-1:0]                            o_evt_credit_stall,
     output logic [NUM_VCS-1:0]                            o_evt_token_empty,
     output logic [NUM_VCS-1:0]                            o_evt_frame_err,
     // Time-slot table wrap (to gys_regs: the applied table becomes active there)
     output logic                                          o_ts_wrap
   );

* ``o_ts_wrap`` is high for one cycle in the cycle whose slot advance moves the index from
  entry 63 to entry 0 (registered, predicted a cycle ahead from the same count).
* ``o_s_tready[v]`` falls only when VC *v*'s ingress queue cannot take the beat; each VC takes
  one beat per cycle.
* ``i_credit_avail[v]`` reflects every consumption reported up to the previous cycle (gys_credit
  registers the consumed count), and may also rise (new grants) or fall to zero (link reset) at
  any cycle. The unit accounts exactly for grants it has decided but not yet reported.
* ``o_credit_consume[v]`` with ``o_credit_consume_slots[v]`` is reported in the cycle the message
  is handed over on a message port (``o_msg_valid[p] && i_msg_ready``).
* Message ports: ``o_msg_valid[1]`` only with ``o_msg_valid[0]``; the two messages are of
  different VCs. ``i_msg_ready`` takes every valid port in that cycle. ``o_msg_data`` holds slot
  *k* of the message in bits ``128k+127:128k``; slots at or above ``o_msg_slots`` are zero.
* Credit fall: when a message granted before a fall of ``i_credit_avail`` (link reset) is no
  longer covered, it is not offered; the next cycle every message granted and not handed over
  returns to the head of its VC's queue, in order, and is granted again once its VC has credit
  for it. A VC left with no credit at all therefore holds only its own queue, never a message
  port, and the consumption reported stays exact (a returned message is reported once, at its
  hand-over).
* Poison injection: a pulse on ``i_inj_poison[v]`` arms a one-shot; the next good message of
  VC *v* whose TLAST beat is taken from the next cycle on is queued and delivered poisoned
  (``o_msg_poison``), and ``o_evt_inj_poison[v]`` pulses one cycle after that beat. A pulse
  while armed, or in the cycle of that beat, merges with the armed injection. A message dropped
  for a framing error does not take the injection.
* Events: ``o_evt_msg[v]`` per message handed over (with its slot count), ``o_evt_credit_stall[v]``
  each cycle VC *v* has a complete message at its head but not enough credit,
  ``o_evt_token_empty[v]`` each cycle its bucket is empty while it has a message,
  ``o_evt_frame_err[v]`` per framing error.
* Arbitration (the QoS scheme): eligible VCs have a complete message at the head, credit for all
  its slots, and are allowed in the current time slot (when ``ts_en``; the slot advances every
  ``ts_period`` cycles through the 64 entries; the grants follow the table from the cycle a slot
  starts). Among eligible VCs the highest ``prio`` wins; at
  equal priority a VC with tokens for the whole message (within its reservation) goes ahead of
  one without; among equals round-robin. Work-conserving: a VC over its reservation still sends
  when nothing else is eligible. A bucket gains ``tb_rate/256`` slot per cycle up to
  ``tb_depth`` slots and pays the message's slots at the grant (it may not go below zero: a
  grant beyond the tokens empties it).

gys_flit_pack (core)
--------------------

.. code-block:: systemverilog

   module gys_flit_pack #(
     parameter int unsigned ROW_W = 512
   ) (
     // Clock and reset (link reset)
     input  logic                                          i_clk,
     input  logic                                          i_rst_n,
     // Tuning values
     input  gys_pkg::pack_cfg_t                            i_cfg,
     // Link mode: FEC on (level, from a synchronizer; changes only while the packer is empty)
     input  logic                                          i_fec_mode,
     // Messages from gys_tx_qos
     input  logic [1:0]                                    i_msg_valid,
     output logic                                          o_msg_ready,
     input  gys_pkg::vc_t [1:0]                            i_msg_vc,
     input  logic [1:0][gys_pkg::MSG_SLOTS_W-1:0]          i_msg_slots,
     input  logic [1:0]                                    i_msg_poison,
     input  logic [1:0][gys_pkg::MSG_MAX_SLOTS*gys_pkg::SLOT_W-1:0] i_msg_data,
     // Flit-body rows to the core-to-lane FIFO
     output logic                                          o_row_valid,
     input  logic                                          i_row_ready,
     output logic [ROW_W-1:0]                              o_row_data,
     output logic                                          o_row_last,
     // Events
     output logic                                          o_evt_flit,
     output logic                                          o_evt_flit_timeout
   );

* ``o_msg_ready`` is a register (stage 1 empty). A message pair taken while the placement
  stage loads reaches the first row in two cycles on an idle path; one cycle more for each cycle
  it waits in stage 1. A flit body is ``ROWS_PER_FLIT`` rows in order, the last with
  ``o_row_last``; it carries TYPE, POISON, the slot codes and the slots, with SEQ, ACK, CREDIT
  and the CRC field zero.
* A flit closes when its 15 slots are full, right after a poisoned message, or when no message
  has arrived for ``flush_timeout`` cycles (0: as soon as no message is pending).
* ``i_fec_mode``: gys_train's ``o_fec_mode`` crossed into the core domain (a level
  synchronizer); it changes only while the lanes are down after a link reset, so the packer
  holds no message when it changes. While it is high a data flit is full at 14 slots
  (``SLOTS_PER_FLIT_FEC``, TYPE 1 to 14): slot 14 and its slot code are always zero (FEC page).
* Sustains 2.93 slots per cycle or more (a row per cycle when fed).

gys_replay (lane)
-----------------

.. code-block:: systemverilog

   module gys_replay #(
     parameter int unsigned ROW_W = 512,
     parameter int unsigned NUM_VCS = 8,
     parameter int unsigned REPLAY_DEPTH = 64,
     parameter logic [7:0]  CFG_ID = 8'h77
   ) (
     // Clock and resets: the link reset, and the block reset of the lane domain (EPOCH only)
     input  logic                                 i_clk,
     input  logic                                 i_rst_n,
     input  logic                                 i_blk_rst_n,
     // Tuning values
     input  gys_pkg::replay_cfg_t                 i_cfg,
     // New flit bodies from the core-to-lane FIFO
     input  logic                                 i_body_valid,
     output logic                                 o_body_ready,
     input  logic [ROW_W-1:0]                     i_body_data,
     input  logic                                 i_body_last,
     // From this end's receive check
     input  logic                                 i_rx_ack_valid,
     input  gys_pkg::seq_t                        i_rx_ack,
     input  logic                                 i_rx_nack,
     input  logic                                 i_rx_init_valid,
     input  gys_pkg::init_fields_t                i_rx_init,
     input  logic                                 i_rx_other_valid,
     input  gys_pkg::seq_t                        i_local_ack,
     input  logic                                 i_local_acc,
     input  logic                                 i_nack_req,
     // This end's receiver credit counts (snapshot from the core) and credit-flit request
     input  gys_pkg::credit_t [NUM_VCS-1:0]       i_credit_cum,
     input  logic                                 i_credit_flit_req,
     output logic                                 o_credit_flit_sent,
     output gys_pkg::credit_t [NUM_VCS-1:0]       o_credit_sent_cum,
     // Link control (gys_train)
     input  logic                                 i_lanes_up,
     input  logic                                 i_retrain,
     output logic                                 o_retrain_req,
     output logic                                 o_init_done,
     output logic                                 o_far_reset,
     // Error injection (single-cycle pulses, one-shot each)
     input  logic                                 i_inj_crc,
     input  logic                                 i_inj_seq,
     input  logic                                 i_inj_ack_drop,
     input  logic                                 i_inj_nack_drop,
     // Rows to gys_mlane
     output logic                                 o_row_valid,
     input  logic                                 i_row_ready,
     output logic [ROW_W-1:0]                     o_row_data,
     output logic                                 o_row_first,
     // Status and events
     output logic [$clog2(REPLAY_DEPTH+1)-1:0]    o_outstanding,
     output logic                                 o_rtt_valid,
     output logic [15:0]                          o_rtt,
     output logic                                 o_evt_tx_data,
     output logic                                 o_evt_tx_ctrl,
     output logic                                 o_evt_replay,
     output logic                                 o_evt_replay_flit,
     output logic                                 o_evt_timer_expiry,
     output logic                                 o_evt_nack_sent,
     output logic                                 o_evt_nack_rcvd,
     output logic                                 o_evt_ack_sent,
     output logic                                 o_evt_inj_crc,
     output logic                                 o_evt_inj_seq,
     output logic                                 o_evt_inj_ack_drop,
     output logic                                 o_evt_inj_nack_drop
   );

* Takes bodies, assigns SEQ, writes them into the replay buffer (single-port RAM wrapper, one flit
  per entry in ROWS_PER_FLIT words of ROW_W bits) and sends them; ``o_body_ready`` is low while
  the buffer is full or the lanes are not up.
* Framer order at each flit boundary: NACK, replay or new data, ACK or credit flit (or CK_INIT
  during the handshake, CK_RESYNC first after a retrain), null idle. It writes ACK
  (``i_local_ack``) and CREDIT (``i_credit_cum``) into every flit it sends, computes the CRC in
  two stages (``gys_crc32_row``) and inserts it in the last row.
* Row output: ``i_row_ready`` is gys_mlane's pull at the pace of the width. A flit's rows, once
  its first row is taken, are offered back to back at the pull rate (``o_row_valid`` stays high
  through the flit). When ``o_row_valid`` is low at a flit boundary, gys_mlane sends a null idle
  flit itself.
* ``i_rx_ack_valid``/``i_rx_ack``: ACK field of each CRC-good non-null flit from the far end;
  ``i_rx_nack`` marks that flit as a NACK. ``i_rx_init_valid`` with ``i_rx_init``: a CK_INIT
  received. ``i_rx_other_valid``: a CRC-good flit that is neither null, CK_INIT nor CK_RESYNC
  (a far end not yet initialized sends those two only).
  ``i_local_acc``: a data flit accepted in order (``i_local_ack`` already updated);
  ``i_nack_req``: a new error episode, one NACK wanted.
* ``i_retrain`` high: finish the current flit, send nothing more; when it falls (lanes up
  again), CK_RESYNC, then go-back-N. ``o_retrain_req`` pulses when the replay count reaches
  ``replay_limit``. ``o_init_done`` is the link-init handshake state; ``o_far_reset`` pulses
  when a CK_INIT with SEEN = 0, or with an EPOCH other than the one recorded at initialization,
  arrives after initialization (protocol page, link-init handshake). ``i_blk_rst_n`` resets
  only the EPOCH count, which the link reset (``i_rst_n``) steps.
* Flit events (``o_evt_tx_data``, ``o_evt_tx_ctrl``, ``o_evt_replay``, ``o_evt_replay_flit``,
  ``o_evt_nack_sent``, ``o_evt_ack_sent``, ``o_evt_inj_crc``, ``o_evt_inj_seq``) pulse one cycle
  after the flit's last row is taken at ``o_row_*`` (events page); the others one cycle after
  their cause.
* ``o_rtt``: lane cycles from a flit's first sending to the ACK that releases it, one sample per
  ACK progress (the newest flit released).
* ``o_credit_flit_sent`` pulses once for every non-null control flit started, one cycle after
  its start, a flit that a flush then discards included (every one carries all counts, whether
  ``i_credit_flit_req`` was high or not); ``o_credit_sent_cum`` holds, from that pulse until the
  next, the counts of ``i_credit_cum`` that flit carried. A standalone credit flit goes only
  while ``i_credit_flit_req`` is high, 16 lane cycles or more after the last control flit
  started while it was high.
* Error injection: each ``i_inj_*`` pulse arms a one-shot that acts on the next eligible item
  at a framer boundary. ``o_evt_inj_ack_drop`` and ``o_evt_inj_nack_drop`` pulse one cycle
  after it acts; ``o_evt_inj_crc`` and ``o_evt_inj_seq`` are flit events (above): one cycle
  after the altered flit's last row is taken, none for a flit that a flush discards. A pulse
  while armed, or in the cycle it acts, merges with the armed injection (one alteration, at most
  one event). The link reset disarms.

  ===============  ==========================================================================
  input            acts on
  ===============  ==========================================================================
  i_inj_crc        the next data flit started (first sending or replay): CRC bit 0 (flit bit
                   2016) inverted after the CRC is computed
  i_inj_seq        the next new data flit: SEQ + 1 on the wire only, the CRC computed over that
                   header; the replay buffer and every replay keep the right SEQ
  i_inj_ack_drop   the next standalone ACK flit: not sent; ACK coalescing restarts as if it
                   had been (a pending credit request is answered at the next boundary)
  i_inj_nack_drop  the next NACK flit: not sent and no longer pending (no
                   ``o_evt_nack_sent``); the far end's replay timer recovers
  ===============  ==========================================================================

gys_rx_check (lane)
-------------------

.. code-block:: systemverilog

   module gys_rx_check #(
     parameter int unsigned ROW_W = 512,
     parameter int unsigned NUM_VCS = 8,
     parameter int unsigned REPLAY_DEPTH = 64,
     parameter logic [7:0]  CFG_ID = 8'h77
   ) (
     // Clock and reset (link reset)
     input  logic                                               i_clk,
     input  logic                                               i_rst_n,
     // Rows from gys_mlane
     input  logic                                               i_row_valid,
     input  logic [ROW_W-1:0]                                   i_row_data,
     input  logic                                               i_row_first,
     input  logic                                               i_lanes_up,
     input  logic                                               i_init_done,
     // FEC mode and the decoder's verdict of the copy whose last row came in the cycle before
     input  logic                                               i_fec_mode,
     input  logic                                               i_vrd_valid,
     input  logic                                               i_vrd_drop,
     input  logic                                               i_vrd_uncorr,
     // Receive mode (stable while the link is up)
     input  gys_pkg::rx_mode_e                                  i_rx_mode,
     // Accepted slots to the lane-to-core FIFO
     output logic                                               o_slot_valid,
     input  logic                                               i_slot_ready,
     output gys_pkg::slot_tag_t [ROW_W/gys_pkg::SLOT_W-1:0]     o_slot_tag,
     output logic [ROW_W/gys_pkg::SLOT_W-1:0][gys_pkg::SLOT_W-1:0] o_slot_data,
     output gys_pkg::entry_ctl_t                                o_slot_ctl,
     // To this end's replay unit
     output logic                                               o_rx_ack_valid,
     output gys_pkg::seq_t                                      o_rx_ack,
     output logic                                               o_rx_nack,
     output logic                                               o_rx_init_valid,
     output gys_pkg::init_fields_t                              o_rx_init,
     output logic                                               o_rx_other_valid,
     output gys_pkg::seq_t                                      o_local_ack,
     output logic                                               o_local_acc,
     output logic                                               o_nack_req,
     // Far-end credit grants, cumulative (to gys_credit through a snapshot crossing)
     output gys_pkg::credit_t [NUM_VCS-1:0]                     o_fe_credit,
     // Events
     output logic                                               o_evt_rx_data,
     output logic                                               o_evt_rx_ctrl,
     output logic                                               o_evt_crc_err,
     output logic                                               o_evt_seq_gap,
     output logic                                               o_evt_dup,
     output logic                                               o_evt_episode,
     output logic                                               o_evt_bad_ctrl,
     output logic                                               o_evt_bad_slot,
     output logic                                               o_evt_slot_overflow
   );

* Rows arrive at the width's pace with ``i_row_first`` on each flit's first row; no
  backpressure. CRC in two stages (``gys_crc32_row``); in store-and-forward the flit is held
  until its CRC is known, so only accepted flits are forwarded (cut-through: last item).
* Output entries: ``SLOTS_PER_ROW`` slot positions per entry, positions in flit order (entry *e*
  holds flit slots ``SLOTS_PER_ROW*e`` onward); only entries with at least one valid slot are
  sent (but cut-through verdict entries). ``slot_tag_t`` gives valid, EOM, poison (on the EOM
  slot of a poisoned flit's last message) and VC. ``i_slot_ready`` low when an entry is offered
  is an overflow: counted, the entry is lost (the FIFO is sized so that it does not happen at
  line rate with one fault per round trip; in cut-through at TESTCHIP a second fault within a
  round trip can fill it: cut-through page, "Sizing of the lane-to-core FIFO").
* Data flits before ``i_init_done`` are discarded. The receiver rules of the protocol page apply:
  exactly one ``o_nack_req`` per episode.
* ``o_fe_credit[v]`` moves forward only (``credit_fwd``), from data-flit CREDIT fields (VC =
  SEQ mod NUM_VCS) and control-flit counts; zero after reset.
* ``o_rx_ack_valid`` for every CRC-good non-null flit; ``o_rx_other_valid`` with it for every
  one that is neither CK_INIT nor CK_RESYNC; ``o_local_ack``/``o_local_acc`` per accepted flit.
* FEC mode (``i_fec_mode``, gys_train's ``o_fec_mode``; it changes only while the lanes are
  down, with no flit in the unit): the rows come from gys_fec's decoder in the framer form, and
  ``i_vrd_valid`` gives the verdict of each copy one lane cycle after its last row, for every
  copy while the lanes are up (``i_vrd_drop`` and ``i_vrd_uncorr`` never both high). A *drop*
  copy is discarded whole as if it had never arrived (no CRC check, no ACK, credit or link-init
  field, no event, no NACK, no sequence or duplicate decision); an *uncorrectable* copy is a CRC
  failure (``o_evt_crc_err``, the error episode and its NACK); a good or corrected copy is
  checked as any flit. A data flit with TYPE 15 or a nonzero code for slot 14 is a bad slot code
  (``o_evt_bad_slot``). With ``i_fec_mode`` low the verdict inputs are ignored and TYPE 15 is
  legal. FEC mode adds no cycle.
* Receive mode ``i_rx_mode`` (``gys_pkg::rx_mode_e``, lane domain; it changes only during the
  link reset, with no flit in the unit). Store-and-forward (``RXM_STORE_FWD``): the entries
  above, ``o_slot_ctl`` all zero. Cut-through (``RXM_CUT_THRU``, cut-through page, "Slot stream
  in cut-through"): only a data flit that streams (SEQ = E, cut-through page) sends entries, any
  other flit none. Its entries 0 to ``ROWS_PER_FLIT-2`` that hold a valid slot leave
  ``tentative`` 2 lane cycles after their row *e+1* arrives, tags from the header; its entry
  ``ROWS_PER_FLIT-1`` always leaves with ``tentative``, ``verdict`` and ``good`` (accepted in
  order with its slots, no tentative entry of it lost to an overflow) in the cycle the first
  store-and-forward entry would (3 lane cycles after the last row); a flit cut short after it
  sent an entry gets a verdict entry with ``good`` 0 and no valid slot, 2 lane cycles after the
  cut; ``flit_tgl`` alternates per flit that sends entries. At most one entry per lane cycle;
  every ACK, credit, NACK, event and sequence decision is that of store-and-forward, in the same
  cycle.

gys_mlane (lane)
----------------

.. code-block:: systemverilog

   module gys_mlane #(
     parameter int unsigned NUM_LANES = 8,
     parameter int unsigned DESKEW_DEPTH = 16
   ) (
     // Clock and reset
     input  logic                                             i_clk,
     input  logic                                             i_rst_n,
     // Tuning values (am_interval, skip_interval)
     input  gys_pkg::lane_cfg_t                               i_cfg,
     // Lane control from gys_train, transmit
     input  gys_pkg::ltx_mode_e [NUM_LANES:0]                 i_tx_mode,
     input  gys_pkg::width_e                                  i_tx_width,
     input  logic [NUM_LANES-1:0][gys_pkg::LANE_ID_W-1:0]     i_tx_map,
     input  logic [NUM_LANES:0][gys_pkg::LANE_ID_W-1:0]       i_tx_ts_log_lane,
     input  logic [gys_pkg::MAX_PHY-1:0]                      i_tx_ts_rx_good,
     input  gys_pkg::lsg_t                                    i_tx_ts_lsg,
     // FEC from gys_train: offer FEC in every TS; FEC mode of the link (null flit line form)
     input  logic                                             i_fec_offer,
     input  logic                                             i_fec_mode,
     // Lane control from gys_train, receive
     input  gys_pkg::width_e                                  i_rx_width,
     input  logic [NUM_LANES-1:0][gys_pkg::LANE_ID_W-1:0]     i_rx_map,
     input  logic                                             i_rx_align_en,
     input  logic [15:0]                                      i_rx_am_interval,
     // Transmit rows from gys_replay
     input  logic                                             i_row_valid,
     output logic                                             o_row_ready,
     input  logic [64*NUM_LANES-1:0]                          i_row_data,
     input  logic                                             i_row_first,
     // Transmit blocks to gys_pcs, one per physical lane per cycle, before scrambling
     output logic [NUM_LANES:0][63:0]                         o_tx_blk_data,
     output gys_pkg::sync_hdr_t [NUM_LANES:0]                 o_tx_blk_hdr,
     // Receive blocks from gys_pcs, lane clock, after descrambling
     input  logic [NUM_LANES:0]                               i_rx_blk_valid,
     input  logic [NUM_LANES:0][63:0]                         i_rx_blk_data,
     input  gys_pkg::sync_hdr_t [NUM_LANES:0]                 i_rx_blk_hdr,
     // Receive rows to gys_rx_check
     output logic                                             o_row_valid,
     output logic [64*NUM_LANES-1:0]                          o_row_data,
     output logic                                             o_row_first,
     // Training and alignment status to gys_train
     output logic [NUM_LANES:0]                               o_rx_ts_valid,
     output gys_pkg::ts_blk_t [NUM_LANES:0]                   o_rx_ts,
     output logic [NUM_LANES:0]                               o_rx_ts_inv,
     // The far end sends wait LIDLE on the physical lane
     output logic [NUM_LANES:0]                               o_rx_far_wait,
     output logic                                             o_rx_aligned,
     output logic                                             o_evt_align_lost,
     output logic [NUM_LANES-1:0]                             o_evt_bip_err,
     output logic [NUM_LANES-1:0][3:0]                        o_bip_err_bits,
     // Logical lanes a deskew FIFO overflow names too late
     output logic [NUM_LANES-1:0]                             o_evt_deskew_ovf,
     // Failed AM check per logical lane, while aligned
     output logic [NUM_LANES-1:0]                             o_evt_am_bad,
     output logic [NUM_LANES:0]                               o_evt_bad_ctrl,
     // Lanes named by the deskew for gys_train's alignment failure reason
     output logic [NUM_LANES:0]                               o_align_bad,
     output logic [NUM_LANES:0]                               o_align_no_am
   );

* Transmit: each physical lane sends per ``i_tx_mode``: LIDLE, TS1 or TS2 (fields from
  ``i_tx_ts_*``, width ``i_tx_width``, physical lane number), data (striping of the rows over
  the ``i_tx_width`` logical lanes, logical lane *l* on physical lane ``i_tx_map[l]``), off
  (constant LIDLE), or wait (``LTX_WAIT``: constant wait LIDLE, lane format page).
  In data mode the unit sends an AM at once, then every ``am_interval`` data blocks at a flit
  boundary, and a SKIP on all lanes every ``skip_interval`` blocks. ``o_row_ready`` pulls one row
  each time the striper needs one. When no row is offered at a flit boundary the unit sends a
  null idle flit (constant rows with ``NULL_FLIT_CRC``), in FEC mode its line form (bytes 0 to
  235 zero, ``gys_fec_pkg::FEC_NULL_TAIL`` in bytes 236 to 255).
* FEC: ``i_fec_offer`` (gys_train's ``o_fec_offer``, a level that changes only in the link
  reset, where no lane sends TS) makes every TS1 a ``BT_TS1F`` and every TS2 a ``BT_TS2F``;
  ``i_fec_mode`` (gys_train's ``o_fec_mode``, stable while any lane is in data mode) selects the
  null idle flit's form. The rows themselves pass gys_fec on both sides (above).
* Receive: logical lane *l* is taken from physical lane ``i_rx_map[l]``; SKIP is dropped before
  the deskew FIFOs; with ``i_rx_align_en`` the lanes deskew on AMs and check every later AM;
  ``o_rx_aligned`` is the alignment state; rows go out with ``o_row_first`` at each flit start.
  ``o_evt_align_lost`` marks every loss: AMs out of step, a deskew overflow, or the timeouts of
  the lane format page (no block popped for 128 lane cycles, no AM for twice the far end's AM
  interval ``i_rx_am_interval`` plus 64 data blocks), so a far end silent on every lane is seen
  here. ``i_rx_am_interval`` is gys_train's ``o_rx_am_interval``, the far end's interval from
  its TS2.
  TS blocks are decoded on every physical lane whatever the map, with ``o_rx_ts_inv`` when the
  block arrives inverted (header SH_DATA and complemented payload); both kinds (TS1/TS2 and
  TS1F/TS2F) are decoded and ``o_rx_ts`` keeps the block type, so gys_train sees the far end's
  offer. ``o_rx_far_wait[p]``: the last block of physical lane *p* other than SKIP was a wait
  LIDLE (registered). BIP errors per logical lane, one event per AM with a mismatch.
* ``o_evt_am_bad[l]``: one pulse per failed AM check of logical lane *l* while aligned (a
  damaged AM, or a good AM naming another lane or width: lane format page, deskew),
  registered, one lane cycle after the AM check (the BIP event comes one cycle later);
  also at the check where the lane's fourth failure in a row loses the alignment.
* ``o_bip_err_bits[l]``: the number of errored BIP-8 bit positions (0 to 8) of the AM check,
  a bit position being errored when the received BIP-8 or its inverted copy disagrees with the
  computed value. Registered; valid in the cycle of ``o_evt_bip_err[l]`` and nonzero exactly
  then (zero in every other cycle). Both leave two lane cycles after the AM check.
* ``o_align_bad``: with ``o_evt_align_lost`` (registered, same cycle), the physical lanes of
  the active logical lanes behind the loss. At a loss by the AM check count, the lanes whose
  count reached ``AM_LOSS_CHECKS``. At a mix of AMs (good or damaged) and data, from the AM
  position (the spacing of the last two AMs, this end's ``am_interval`` before the first AM
  check): at it, the lanes without an AM; before it, the lanes showing an AM. Past it, or with
  ``am_interval = 0``, the minority: without an AM when most heads are AMs, else those showing
  an AM; none on a tie. None at a deskew overflow or a timeout. Zero in every other cycle.
* ``o_align_no_am``: while hunting, once some active lane has shown a good AM at its head since
  hunting began, the physical lanes of the active lanes that have not (a lane whose AMs all
  arrive damaged included), and the physical lanes of the active lanes named too late at a
  deskew overflow since hunting began (lane format page, deskew); zero otherwise.
* ``o_evt_deskew_ovf[l]``: registered, the cycle after a write into a full deskew FIFO, on the
  logical lanes that overflow names too late (lane format page, deskew); an overflow that
  names no lane fires none.

gys_pcs (one per physical lane)
-------------------------------

.. code-block:: systemverilog

   module gys_pcs (
     // Lane clock domain: clock and reset
     input  logic                       i_clk,
     input  logic                       i_rst_n,
     // Lane controls (lane clock)
     input  logic                       i_tx_invert,
     input  logic                       i_rx_invert,
     input  gys_pkg::prbs_mode_e        i_prbs_mode,
     input  logic                       i_prbs_err_inject,
     input  logic                       i_loopback,
     // Error injection (lane clock): flip bit i_inj_bit_idx of the next word sent
     input  logic                       i_inj_bit_flip,
     input  logic [6:0]                 i_inj_bit_idx,
     // Transmit blocks from gys_mlane (lane clock, before scrambling)
     input  logic [63:0]                i_tx_blk_data,
     input  gys_pkg::sync_hdr_t         i_tx_blk_hdr,
     // PHY transmit (lane clock)
     output logic [63:0]                o_phy_tx_data,
     output gys_pkg::sync_hdr_t         o_phy_tx_hdr,
     // PHY receive (recovered clock)
     input  logic                       i_phy_rx_clk,
     input  logic                       i_phy_rx_valid,
     input  logic [63:0]                i_phy_rx_data,
     input  logic [1:0]                 i_phy_rx_hdr,
     input  logic                       i_phy_sig_det,
     // Receive blocks to gys_mlane (lane clock, descrambled)
     output logic                       o_rx_blk_valid,
     output logic [63:0]                o_rx_blk_data,
     output gys_pkg::sync_hdr_t         o_rx_blk_hdr,
     // Status and events (lane clock)
     output logic                       o_rx_locked,
     output logic                       o_prbs_locked,
     output logic                       o_evt_hdr_err,
     output logic                       o_evt_lock_gained,
     output logic                       o_evt_lock_lost,
     output logic                       o_evt_skip_ins,
     output logic                       o_evt_skip_del,
     output logic                       o_evt_eb_err,
     output logic                       o_evt_prbs_err,
     output logic                       o_evt_inj_bit_flip,
     // PRBS wrong-bit count and its clear (lane clock)
     input  logic                       i_prbs_cnt_clr,
     output logic                       o_prbs_cnt_busy,
     output logic [15:0]                o_prbs_cnt
   );

* Transmit: scrambler, then PRBS replacement when ``i_prbs_mode`` is not PRBS_OFF, then polarity.
  Latency fixed (give it in the unit page).
* Receive in ``i_phy_rx_clk``: receive-valid gating, polarity, PRBS checker on raw words, block
  lock over the 66-position barrel, descrambler, elastic buffer written in the receive clock and
  read in ``i_clk`` with SKIP deletion and repetition. ``i_phy_sig_det`` low holds the lane
  unlocked. The receive-domain reset comes from ``i_rst_n`` through ``gys_rst_sync``.
* Loopback: ``i_loopback`` feeds the transmitted words back into the receive path and switches
  the receive domain to ``i_clk`` through ``gys_clk_mux``, with the receive reset held across
  the switch. While the lane is looped, ``o_phy_tx_*`` carries a constant all-zero word
  (header 00 at every bit offset, so the far end cannot lock to it and sees the lane lose
  lock); the looped words are the stream that would have been sent. The PHY word switches at a
  word boundary, with the receive clock select (timing in the unit page).
* Receive events are counted exactly across the clock crossing (several events in the receive
  clock become as many pulses in the lane clock).
* PRBS count: ``o_prbs_cnt`` is the number of wrong bits the checker found (one per wrong bit
  while locked, 16 bits, saturating) since the last clear or the receive reset sequence,
  counted in the receive clock and shown in ``i_clk`` a few lane cycles later (not one per lane
  cycle: a word may carry 66). A single-cycle ``i_prbs_cnt_clr`` clears it in the receive
  clock; ``o_prbs_cnt_busy`` is high from the next cycle until ``o_prbs_cnt`` is a count taken
  after the clear reached the receive clock (no wrong bit found before that is in it).
* Bit-flip injection: a pulse on ``i_inj_bit_flip`` arms a one-shot with ``i_inj_bit_idx``
  (0 and 1 the sync header bits, 2 to 65 payload bit idx - 2, in sending order); the next word
  sent has that bit inverted after the scrambler, PRBS and polarity, two lane cycles after the
  pulse, and ``o_evt_inj_bit_flip`` pulses in the cycle that word is on ``o_phy_tx_*`` (in
  loopback the flipped word is the looped one). An index above 65 flips nothing (the event is
  still given). A pulse while armed merges (its index is ignored). ``i_prbs_err_inject`` is
  unchanged.

gys_train (lane)
----------------

.. code-block:: systemverilog

   module gys_train #(
     parameter int unsigned NUM_LANES = 8,
     parameter logic [7:0]  CFG_ID = 8'h77
   ) (
     // Clock and reset
     input  logic                                          i_clk,
     input  logic                                          i_rst_n,
     // Tuning values and software commands
     input  gys_pkg::lane_cfg_t                            i_cfg,
     input  logic                                          i_sw_retrain,
     input  logic [NUM_LANES:0]                            i_force_fail,
     input  logic                                          i_clear_failed,
     input  logic                                          i_link_disable,
     // Repair request from the far end (sideband): this end's transmit lane to fail
     input  logic                                          i_far_fail_valid,
     input  logic [gys_pkg::LANE_ID_W-1:0]                 i_far_fail_lane,
     input  gys_pkg::lsg_t                                 i_far_fail_lsg,
     // PHY and PCS status per physical lane
     input  logic [NUM_LANES:0]                            i_phy_tx_ready,
     input  logic [NUM_LANES:0]                            i_rx_locked,
     input  logic [NUM_LANES:0]                            i_evt_lock_lost,
     input  logic [NUM_LANES:0]                            i_phy_sig_det,
     // From gys_mlane
     input  logic [NUM_LANES:0]                            i_rx_ts_valid,
     input  gys_pkg::ts_blk_t [NUM_LANES:0]                i_rx_ts,
     input  logic [NUM_LANES:0]                            i_rx_ts_inv,
     input  logic [NUM_LANES:0]                            i_rx_far_wait,
     input  logic                                          i_rx_aligned,
     input  logic                                          i_evt_align_lost,
     input  logic [NUM_LANES-1:0]                          i_evt_bip_err,
     input  logic [NUM_LANES-1:0][3:0]                     i_bip_err_bits,
     input  logic [NUM_LANES:0]                            i_align_bad,
     input  logic [NUM_LANES:0]                            i_align_no_am,
     // From the link layer
     input  logic                                          i_retrain_req,
     input  logic                                          i_far_reset,
     input  logic                                          i_progress,
     // Lane control to gys_mlane and gys_pcs
     output gys_pkg::ltx_mode_e [NUM_LANES:0]              o_tx_mode,
     output gys_pkg::width_e                               o_tx_width,
     output logic [NUM_LANES-1:0][gys_pkg::LANE_ID_W-1:0]  o_tx_map,
     output logic [NUM_LANES:0][gys_pkg::LANE_ID_W-1:0]    o_tx_ts_log_lane,
     output logic [gys_pkg::MAX_PHY-1:0]                   o_tx_ts_rx_good,
     output gys_pkg::lsg_t                                 o_tx_ts_lsg,
     output gys_pkg::width_e                               o_rx_width,
     output logic [NUM_LANES-1:0][gys_pkg::LANE_ID_W-1:0]  o_rx_map,
     output logic                                          o_rx_align_en,
     output logic [15:0]                                   o_rx_am_interval,
     output logic [NUM_LANES:0]                            o_rx_invert,
     // Link control
     output logic                                          o_link_rst_n,
     output logic                                          o_lanes_up,
     output logic                                          o_retrain,
     // FEC: this end's offer (to gys_mlane's TS), the link's mode, the far end's offer (status)
     output logic                                          o_fec_offer,
     output logic                                          o_fec_mode,
     output logic                                          o_fec_far_offer,
     // Status and events
     output logic [3:0]                                    o_state,
     output logic [NUM_LANES:0]                            o_lane_failed,
     output gys_pkg::lane_fail_e [NUM_LANES:0]             o_lane_fail_reason,
     output gys_pkg::retrain_cause_e                       o_retrain_cause,
     // Repair request to the far end (sideband): the far end's transmit lane that failed here
     output logic                                          o_fail_report_valid,
     output logic [gys_pkg::LANE_ID_W-1:0]                 o_fail_report_lane,
     output gys_pkg::lsg_t                                 o_fail_report_lsg,
     input  logic                                          i_fail_report_ready,
     output logic                                          o_tx_ready_drop_sticky,
     output logic                                          o_link_down_sticky,
     output logic                                          o_evt_retrain,
     output logic                                          o_evt_lane_fail,
     output logic                                          o_evt_link_down
   );

* ``o_link_rst_n`` is the link reset (lane clock; the top crosses it into the core domain with
  ``gys_rst_sync``). ``i_progress`` (ACK progress) marks a retrain as successful.
* ``o_retrain`` is high from the retrain cause until the lanes are up again; ``o_lanes_up`` high
  when aligned in data mode. ``o_tx_up`` (transmit lanes carry the link layer's flits) rises
  with ``o_lanes_up`` and stays high through S_DRAIN whatever the receive alignment does, so
  that the flit on the wire is finished, and FEC-encoded, before the lanes leave data mode; it
  gives gys_replay its ``i_lanes_up`` and gys_fec its ``i_tx_up`` (low: the encoder empties its
  buffer and closes the open flit). The receive side (gys_rx_check, the FEC decoder) keeps
  ``o_lanes_up``.
* FEC negotiation (FEC page, FEC mode in the block), all registered levels:

  * ``o_fec_offer``: ``i_cfg.fec_req`` taken in every cycle of the link reset (state 0), one
    cycle later; held through every retrain. gys_mlane sends TS1F/TS2F while it is high.
  * ``o_fec_mode``: set one cycle after the receive map is latched at the end of the TS2
    exchange (state 5 to 6), before data mode: high when ``o_fec_offer`` is high and every lane
    of the receive map had the far end's offer in its last TS2. Decided at each latch of the
    training after a link reset until the lanes are up, then held through retrains; cleared
    by the link reset. Stable while ``o_lanes_up`` is high.
  * ``o_fec_far_offer``: the far end's offer on the lanes of the receive map, from the training
    that last brought the lanes up; zero until the first lanes up after the block reset.
  * A far end that changed its offer went through a link reset: at a later training's latch
    (a retrain) whose far-end offer differs from the one the mode was decided with, this end
    takes a link reset itself (state 6 to 0 one cycle after the latch, ``o_link_rst_n`` low,
    the failed set cleared), so both ends decide the mode again with the same offers. It is not
    a retrain and not a link down (no ``o_evt_retrain``, no ``o_evt_link_down``, no sticky
    flag); ``o_retrain_cause`` becomes FAR_FEC. A retrain with an unchanged far-end offer keeps
    the mode and ``o_link_rst_n``.
* ``i_phy_sig_det`` is the PHY signal detect per physical lane, asynchronous (synchronized
  inside with ``gys_sync``); it only selects the failure reason.
* ``i_bip_err_bits`` is gys_mlane's ``o_bip_err_bits``: a lane in use fails while up when, with
  its ``i_evt_bip_err``, the errored bits of that AM interval are over ``bip_thresh``.
* ``o_lane_fail_reason[p]``: why physical lane *p* failed, registered, set in the cycle
  ``o_lane_failed[p]`` rises, kept unchanged while it stays high and cleared with it at the
  link reset, a software clear or the return of the lane; nonzero exactly when
  ``o_lane_failed[p]`` is high. Codes (``gys_pkg::lane_fail_e``, ``LANE_FAIL_W`` = 4):

  ====  ============  ==========================================================================
  code  name          lane failed because
  ====  ============  ==========================================================================
  0     NONE          not failed
  1     NO_LOCK       no block lock at the attempt timeout, at the join end, or at the end of
                      the hold phase of a retrain
  2     NO_TRAIN      block lock but no TS exchange (not ready) when the join ended
  3     BIP           errored BIP-8 bits of one AM interval over ``bip_thresh`` while up
  4     LOCK_LOST     block lock lost while ready in an attempt, while draining, aligning or up
  5     SIG_LOST      NO_LOCK or LOCK_LOST with signal detect low in the cycle the lane failed
  6     ALIGN         named by the deskew (``i_align_bad``) at two alignment losses in a row,
                      or named while hunting (``i_align_no_am``: no AM, or too late at a deskew
                      overflow) at a watchdog expiry
  7     NUM_TIMEOUT   ready, but its far-end numbering (16 identical TS2) not consistent when
                      the numbering wait expired, while other training lanes remain
  8     SW_FORCE      failed by ``i_force_fail``
  9     FAR_REQ       failed by a repair request (``i_far_fail_valid``)
  ====  ============  ==========================================================================

  Causes in the same cycle: SIG_LOST, LOCK_LOST, NO_LOCK, BIP, NO_TRAIN, ALIGN, NUM_TIMEOUT,
  SW_FORCE, FAR_REQ, first listed wins.
* Software and sideband controls (lane clock; the register unit drives them through the common
  cells):

  * ``i_force_fail[p]`` pulse: physical lane *p* (enabled, not yet failed, outside link reset)
    fails with SW_FORCE; if it carries data in either direction the link retrains at once
    (cause FORCE_FAIL), during training the attempt restarts, otherwise nothing else happens.
  * ``i_clear_failed`` pulse: the failed set and the reasons clear in the next cycle (a failure
    of the same cycle is lost) and the link retrains (cause CLEAR_FAILED); during training the
    attempt restarts. The retrain uses every enabled lane the far end also trains, so the
    widest width the good lanes allow; the far end takes back the lanes it had failed on
    these wires (far-end return, below), so a clear at one end restores both ends.
  * ``i_link_disable`` level: while high the state is link reset, ``o_link_rst_n`` low and
    every lane LTX_OFF (the failed set clears as at any link reset); after it falls the link
    trains from the start (cause LINK_DISABLE, held until the next retrain).
  * ``i_far_fail_valid`` pulse with ``i_far_fail_lane``: as ``i_force_fail`` for that physical
    lane, with reason FAR_REQ and cause FAR_REQ; a lane number above ``NUM_LANES`` is ignored,
    and so is a request whose ``i_far_fail_lsg`` (the far end's lane-state generation when it
    made the request) differs from the generation of the far end's last TS, or that comes
    before any far-end TS since the block reset: the far end has trained its lanes again
    since, or taken back the lane after this end's clear (gys_train unit page, Far-end
    return).
  * ``o_tx_ts_lsg``: this end's lane-state generation (software clears, link resets, changes
    of the enabled lanes outside link reset, every lane leaving the failed set otherwise:
    returns to full width and far-end returns; one step at most between two TS or reports
    sent, modulo 256), sent in every TS.
  * ``o_fail_report_valid`` pulse with ``o_fail_report_lane``: a lane of this end failed for a
    reason other than FAR_REQ (so that a request never bounces back); the lane number is the
    far end's transmit physical lane on that wire, the last TS ``phy_lane`` received on it
    since the block reset, or this end's lane number if none was received;
    ``o_fail_report_lsg`` is this end's generation. One report at a
    time, lowest physical lane first, while ``i_fail_report_ready`` (level: the crossing to the
    sideband has room) is high and no report was given in the cycle before; the others wait
    in the pending set, so none is lost however many lanes fail together. A lane failing
    again after a clear is reported again. A link reset (state 0) drops the reports still
    pending (their lanes are no longer failed); a report already given still goes out.
* No lane left to train: when every enabled lane is failed (the failures of the cycle
  included, no ``i_clear_failed`` with them) in a training state (1 to 7) or at the end of the
  drain (9), the next state is link reset (0) and the failed set clears, as at any link reset.
  It is not a retrain and not a link down (no ``o_evt_retrain``, no ``o_evt_link_down``, no
  sticky flag); ``o_retrain_cause`` keeps its rule. So software failing every training lane
  causes a link reset that clears those failures too.
* Enabled lanes (``i_cfg.lane_enable``, a link-reset field): a change outside the link reset
  state (the link-init handshake's link reset, ``i_far_reset``, keeps the lanes up) retrains
  from the up state (cause LANE_ENABLE), restarts an attempt from state 4 to 7 (cause
  LANE_ENABLE) and joins the lanes added to an attempt in states 1 to 3; it steps this end's
  generation, so the far end takes back the lanes added (far-end return). The link then runs
  on the new set.
* Transmit mode of a failed lane: ``LTX_WAIT`` (wait LIDLE) while its reason is NO_TRAIN or
  FAR_REQ, which wait on the far end; ``LTX_OFF`` for the other reasons and for disabled
  lanes.
* Return to full width: while the up state holds at a width below the widest the enabled lanes
  allow, each failed enabled lane whose reason is a fault of this end's receive wire (NO_LOCK,
  LOCK_LOST, SIG_LOST, BIP, ALIGN, NUM_TIMEOUT) with signal detect and block lock counts its
  stable lane cycles (the count restarts when either drops or the link leaves the up state).
  A lane failed with NO_TRAIN or FAR_REQ counts only while ``i_rx_far_wait`` shows the far
  end's wait LIDLE on it (as sent or inverted), and then at any width, full width included: the
  far end then waits on this end too, and neither would train it again. Otherwise such a lane,
  and one failed with SW_FORCE, is not counted: its lock may be
  on the far end's lane-off blocks while the other direction is dead, or while the far end
  keeps it failed. When one count reaches 4096 the link retrains (cause RETURN); at any retrain from
  the up state every such lane counted to 2048 or more leaves the failed set, and the far end
  takes it back on this end's TS1 (far-end return). Hold-off: after each such return of a
  lane since the last link reset or ``i_clear_failed``, its count runs at half the rate before
  (at most an eighth), so a flapping lane costs ever fewer retrains and still comes back.
* Far-end return: a failed enabled lane, not failed by software (reason other than SW_FORCE),
  with signal detect and block lock, on which 4 TS1 of either polarity arrive (this end need
  not know the polarity of a lane it has never trained) in any state but link reset
  carrying a far-end lane-state generation other than the one seen when the lane failed (the
  far end has cleared or returned the lane and trains it), leaves the failed set at once and
  its reason clears; it is not a retrain cause (the far end's TS1 on the lanes in use retrain
  this end). TS1 that answer a retrain of this end carry the old generation and return
  nothing. No hold-off applies: one return per change of the far end's generation. The unit
  page (train, Far-end return) gives the ordering hazards.
* ``o_retrain_cause`` (``gys_pkg::retrain_cause_e``), registered with ``o_evt_retrain``: the
  cause of the last retrain from the up state (first of LOCK_LOST, BIP, FORCE_FAIL, FAR_REQ,
  CLEAR_FAILED, RETURN, LANE_ENABLE, REPLAY, SW, FAR_TS1, ALIGN_LOST), or of the last restart
  in training that has one (CLEAR_FAILED, FORCE_FAIL, FAR_REQ, FAR_TS1, WATCHDOG, LOCK_LOST,
  LANE_ENABLE; a timeout
  restart keeps the cause it belongs to), or FAR_FEC after the link reset for a changed far-end
  FEC offer, or LINK_DISABLE while and after the link is disabled. RC_NONE until the first one
  after the block reset.

gys_credit (core)
-----------------

.. code-block:: systemverilog

   module gys_credit #(
     parameter int unsigned NUM_VCS = 8,
     parameter int unsigned ROW_W = 512,
     parameter int unsigned RXBUF_BYTES = 32768
   ) (
     // Clock, block reset and link reset (both synchronous, core clock)
     input  logic                                      i_clk,
     input  logic                                      i_rst_n,
     input  logic                                      i_link_rst_n,
     // Tuning values
     input  gys_pkg::credit_cfg_t                      i_cfg,
     // Sender side: far-end grants (snapshot) and consumption by the arbiter
     input  logic                                      i_fe_credit_valid,
     input  gys_pkg::credit_t [NUM_VCS-1:0]            i_fe_credit,
     input  logic [NUM_VCS-1:0]                        i_consume,
     input  logic [NUM_VCS-1:0][gys_pkg::MSG_SLOTS_W-1:0] i_consume_slots,
     output gys_pkg::credit_t [NUM_VCS-1:0]            o_avail,
     // Receiver side: slots written and freed in the receive buffer
     input  logic [NUM_VCS-1:0][gys_pkg::RX_CNT_W-1:0]   i_rcvd_slots,
     input  logic [NUM_VCS-1:0][gys_pkg::RX_CNT_W-1:0]   i_freed_slots,
     // This end's grants to the framer (snapshot) and credit-flit request
     output gys_pkg::credit_t [NUM_VCS-1:0]            o_grant_cum,
     output logic                                      o_credit_flit_req,
     input  logic                                      i_credit_flit_sent,
     input  gys_pkg::credit_t [NUM_VCS-1:0]            i_credit_sent_cum,
     // Status
     output logic [NUM_VCS-1:0][10:0]                  o_held_slots,
     output logic                                      o_evt_credit_flit_req
   );

* ``o_avail[v] = (R[v] - C[v]) mod 2048`` with ``C`` registered: a consumption in cycle *t* is in
  ``o_avail`` from cycle *t+1*. ``i_fe_credit`` values apply as forward moves; at link reset R
  and C clear.
* ``o_grant_cum``: this end's ``G[v]``, zero at link reset, grown so that the buffer can always
  hold what is granted (page rounding counted), within the VC's reserve, the shared pool and
  the cap. ``i_rcvd_slots``/``i_freed_slots`` are per-cycle counts from gys_rx_buf.
* ``o_credit_flit_req`` is a level, dropped by ``i_credit_flit_sent`` (the framer sent a
  non-null control flit, which carries every count), which comes with ``i_credit_sent_cum``,
  the counts that flit carried. Unreturned credit is measured against the counts of the last
  report, and the credit timer restarts at each: they are older than ``o_grant_cum`` by the two
  crossings (grants to the framer, the report back), and grants made meanwhile are still
  unreturned. The crossing before this port brings at most one report per round trip and
  coalesces those that find it busy (a later report carries newer cumulative counts).

gys_rx_buf (core)
-----------------

.. code-block:: systemverilog

   module gys_rx_buf #(
     parameter int unsigned NUM_VCS = 8,
     parameter int unsigned ROW_W = 512,
     parameter int unsigned RXBUF_BYTES = 32768
   ) (
     // Clock, block reset and link reset (both synchronous, core clock)
     input  logic                                            i_clk,
     input  logic                                            i_rst_n,
     input  logic                                            i_link_rst_n,
     // This end's cumulative grants (gys_credit o_grant_cum)
     input  gys_pkg::credit_t [NUM_VCS-1:0]                  i_grant_cum,
     // Slots from the lane-to-core FIFO
     input  logic                                            i_slot_valid,
     output logic                                            o_slot_ready,
     input  gys_pkg::slot_tag_t [ROW_W/gys_pkg::SLOT_W-1:0]  i_slot_tag,
     input  logic [ROW_W/gys_pkg::SLOT_W-1:0][gys_pkg::SLOT_W-1:0] i_slot_data,
     input  gys_pkg::entry_ctl_t                             i_slot_ctl,
     // Receive mode: cut-through egress rules (stable while the link is up)
     input  logic                                            i_cut_thru,
     // Fabric egress: AXI4-Stream master per VC
     output logic [NUM_VCS-1:0]                              o_m_tvalid,
     input  logic [NUM_VCS-1:0]                              i_m_tready,
     output logic [NUM_VCS-1:0][ROW_W-1:0]                   o_m_tdata,
     output logic [NUM_VCS-1:0][ROW_W/8-1:0]                 o_m_tkeep,
     output logic [NUM_VCS-1:0]                              o_m_tlast,
     output logic [NUM_VCS-1:0]                              o_m_tuser,
     // Credit accounting to gys_credit
     output logic [NUM_VCS-1:0][gys_pkg::RX_CNT_W-1:0]       o_rcvd_slots,
     output logic [NUM_VCS-1:0][gys_pkg::RX_CNT_W-1:0]       o_freed_slots,
     // Events
     output logic [NUM_VCS-1:0]                              o_evt_msg_out,
     output logic [NUM_VCS-1:0]                              o_evt_overrun,
     output logic [NUM_VCS-1:0]                              o_evt_len_err,
     output logic [NUM_VCS-1:0]                              o_evt_abort
   );

* Cut-through (``i_cut_thru``, ``i_slot_ctl``, ``o_evt_abort``): the rules of the cut-through
  page, "Receive buffer in cut-through" (tentative slots, commit, rollback, the abort beat and
  the redelivery); with ``i_cut_thru`` low every entry is committed and ``o_evt_abort`` stays
  zero. The slot counts are ``gys_pkg::RX_CNT_W`` bits wide for the cut-through commit report.
  In store-and-forward ``o_rcvd_slots`` carries at most ``SLOTS_PER_ROW`` per cycle, and
  ``o_freed_slots`` a beat's slots (at most ``SLOTS_PER_ROW``) plus, in the cycle after the
  truncation of a link-reset cut, the VC's open message (at most four slots): at most
  ``SLOTS_PER_ROW + 4`` per cycle.

* Pages of one row (``SLOTS_PER_ROW`` slots) on single-port RAM banks; a free list of pages,
  per-VC page lists, per-VC tail-page staging. Each VC's slots are packed contiguously, so a VC
  holding *n* slots uses at most ``ceil(n / SLOTS_PER_ROW) + 1`` pages. ``o_slot_ready`` stays
  high at the sustained rate (one entry per cycle).
* A message is eligible for egress once its EOM slot is in; egress realigns the VC's slots into
  beats under TREADY backpressure, one beat per cycle per VC, more than one beat per cycle in
  aggregate.
* ``o_rcvd_slots[v]`` slots of VC *v* accepted this cycle; ``o_freed_slots[v]`` slots whose space
  was released this cycle. A fifth slot without EOM ends the message, which is delivered with
  TUSER poison and counted in ``o_evt_len_err`` (in cut-through once its slots are committed:
  none for slots a rollback removes).
* ``i_grant_cum[v]`` is ``G[v]`` of gys_credit (same core clock, cleared by the link reset).
  A slot of VC *v* is accepted only while the slots of VC *v* accepted since the link reset
  stay within ``G[v]``: with ``received[v]`` those slots modulo 2048, the slot is accepted when
  ``(G[v] - received[v]) mod 2048`` is in 1..1023, and ``received[v]`` then counts it. Any
  other slot of VC *v* (the sender broke the credit rule) is dropped and counted in
  ``o_evt_overrun[v]`` (one pulse per entry and VC), without harm to other VCs: since
  gys_credit never grants more than the buffer can hold for a VC, a VC that keeps the rule is
  never dropped, whatever another VC sends. The link reset clears ``received[v]`` together
  with ``G[v]``; slots taken before a link reset are not counted against the grants after it.
  The whole messages the buffer holds are kept across the link reset and delivered. Each VC's
  open message (its slots after its last message end, whose EOM the link reset lost) is
  ended after the link reset: dropped, its slots reported in ``o_freed_slots``, or, in
  cut-through with a beat of it transferred, ended by the abort beat and not delivered again;
  the VC's next slot starts a new message. Two cases of entries taken around a link reset are
  dropped (gys_rx_buf unit page, Link reset). ``o_slot_ready`` is low from the end of the link
  reset until the buffer has done so (a few cycles).

gys_sb (core)
-------------

.. code-block:: systemverilog

   module gys_sb #(
     parameter int unsigned NUM_LANES = 8,
     parameter logic [7:0]  CFG_ID = 8'h00
   ) (
     // Clock and reset (core)
     input  logic                                 i_clk,
     input  logic                                 i_rst_n,
     // Sideband pins: forwarded clock and data out; in (asynchronous)
     output logic                                 o_sb_clk,
     output logic                                 o_sb_data,
     input  logic                                 i_sb_clk,
     input  logic                                 i_sb_data,
     // Register bus target: SB block
     input  logic                                 i_req_valid,
     input  gys_reg_pkg::reg_req_t                i_req,
     output logic                                 o_rsp_valid,
     output gys_reg_pkg::reg_rsp_t                o_rsp,
     // Register bus target: REMOTE window (address bit 15 set)
     input  logic                                 i_win_valid,
     input  gys_reg_pkg::reg_req_t                i_win_req,
     output logic                                 o_win_rsp_valid,
     output gys_reg_pkg::reg_rsp_t                o_win_rsp,
     // Remote master into gys_regs: the far end's accesses
     output logic                                 o_rmt_req_valid,
     input  logic                                 i_rmt_req_ready,
     output gys_reg_pkg::reg_req_t                o_rmt_req,
     input  logic                                 i_rmt_rsp_valid,
     input  gys_reg_pkg::reg_rsp_t                i_rmt_rsp,
     // Training parameters: this end's (core-domain copy) and the far end's
     input  gys_reg_pkg::sb_param_t               i_local_param,
     output gys_reg_pkg::sb_param_t               o_far_param,
     output logic                                 o_far_param_valid,
     // Repair: this end's receiver failed a lane; the far end's did
     input  logic                                 i_fail_report_valid,
     input  logic [gys_sb_pkg::LANE_W-1:0]        i_fail_report_lane,
     input  gys_pkg::lsg_t                        i_fail_report_lsg,
     output logic                                 o_far_fail_valid,
     output logic [gys_sb_pkg::LANE_W-1:0]        o_far_fail_lane,
     output gys_pkg::lsg_t                        o_far_fail_lsg,
     // Raw interrupt causes: this end's, the far end's
     input  gys_reg_pkg::irq_vec_t                i_irq_raw,
     output gys_reg_pkg::irq_vec_t                o_far_irq_raw,
     // Injection: corrupt the CRC of the next packet sent
     input  logic                                 i_inj_crc,
     // Interrupt cause pulses and events
     output gys_reg_pkg::sb_irq_t                 o_irq,
     output gys_sb_pkg::sb_evt_t                  o_evt
   );

* Everything is in the core clock and the core block reset, but the two receive pins, which
  are asynchronous (synchronized inside, unit page: Line and timing).
* The two register-bus targets are independent, each with one request outstanding (request
  strobe, exactly one answer strobe one or more cycles later). The SB block answers the next
  cycle, err for an unmapped offset, for an address outside the block and for a write with byte
  enables to a RO register. A window access answers when the far end does: its data and err,
  or err for a remote timeout, retry exhaustion or the sideband not up.
* The remote master is valid/ready with one ``i_rmt_rsp_valid`` strobe per request, at most one
  outstanding; it never waits for this end's own window access.
* ``i_local_param.cfg_id`` is replaced by ``CFG_ID``; good-lane bits above ``NUM_LANES`` are
  cleared. ``o_far_param`` changes only as a whole set, with ``o_far_param_valid``.
* ``i_fail_report_*``: a lane this end's receiver failed, numbered as the far end's transmit
  physical lane. ``o_far_fail_*``: the far end failed the lane it receives from this end's
  transmit physical lane ``o_far_fail_lane``. Pulses, no back-pressure. Each carries the
  requester's lane-state generation (``_lsg``), passed through unchanged.
* ``i_inj_crc``: a pulse; requests before the next packet starts merge into one.
* ``o_irq``: single-cycle cause pulses (``gys_reg_pkg::sb_irq_t``) for gys_regs.
  ``o_evt``: single-cycle event pulses (``gys_sb_pkg::sb_evt_t``), mapped one to one onto the
  ``sb_*`` fields of ``evt_core_t``.
gys_dbg (core, with a lane-clock input side)
--------------------------------------------

.. code-block:: systemverilog

   module gys_dbg #(
     parameter int unsigned NUM_LANES = 8,
     parameter int unsigned NUM_VCS = 8,
     parameter int unsigned TRACE_DEPTH = 2048,
     parameter int unsigned NUM_COUNTERS = 64,
     parameter int unsigned AXI_ADDR_W = 48,
     parameter int unsigned AXI_ID_W = 4,
     parameter int unsigned CNT_W = 48   // below 48 only for short-width tests
   ) (
     // Clocks and block resets (not the link reset)
     input  logic                         i_clk,          // core
     input  logic                         i_rst_n,
     input  logic                         i_clk_lane,
     input  logic                         i_rst_lane_n,
     // Register bus target (core): DBG block
     input  logic                         i_req_valid,
     input  gys_reg_pkg::reg_req_t        i_req,
     output logic                         o_rsp_valid,
     output gys_reg_pkg::reg_rsp_t        o_rsp,
     // Events and trace context, core domain
     input  gys_evt_pkg::evt_core_t       i_evt_core,
     input  gys_evt_pkg::trace_ctx_core_t i_ctx_core,
     // Events, trace context and ACK round-trip samples, lane domain
     input  gys_evt_pkg::evt_lane_t       i_evt_lane,
     input  gys_evt_pkg::trace_ctx_lane_t i_ctx_lane,
     input  logic                         i_rtt_valid,
     input  logic [15:0]                  i_rtt,
     // AXI4 write master, core domain
     output logic                         o_awvalid,
     input  logic                         i_awready,
     output logic [AXI_ID_W-1:0]          o_awid,
     output logic [AXI_ADDR_W-1:0]        o_awaddr,
     output logic [7:0]                   o_awlen,
     output logic [2:0]                   o_awsize,
     output logic [1:0]                   o_awburst,
     output logic [3:0]                   o_awcache,
     output logic [2:0]                   o_awprot,
     output logic                         o_wvalid,
     input  logic                         i_wready,
     output logic [127:0]                 o_wdata,
     output logic [15:0]                  o_wstrb,
     output logic                         o_wlast,
     input  logic                         i_bvalid,
     output logic                         o_bready,
     input  logic [AXI_ID_W-1:0]          i_bid,
     input  logic [1:0]                   i_bresp,
     // Interrupt causes (core, single-cycle pulses) to gys_regs
     output gys_reg_pkg::dbg_irq_t        o_irq
   );

* Register bus: one request at a time; ``o_rsp_valid`` two cycles after ``i_req_valid``, one
  per request; ``err`` for an unmapped DBG offset and for a write to a RO register; reads of
  DBG_CMD return 0.
* Events: the fields of ``i_evt_core`` and ``i_evt_lane`` are single-cycle pulses per event in
  their domain's clock (``slots_in``: the slot count); ``i_rtt_valid`` carries one round-trip
  sample of ``i_rtt`` lane cycles. Every event and sample is counted, any number per cycle.
* AXI4: AWSIZE 4 (16 bytes), AWBURST INCR, AWLEN 0..15, AWCACHE 0b0011, AWPROT 0, AWID 0,
  WSTRB all ones; no burst crosses a 4 KB boundary; up to 8 bursts outstanding; W may lead AW;
  BREADY is always high. i_bid is expected to be 0.
* ``o_irq``: trace trigger, trace done, drain done, counter overflow, AXI error (SLVERR or
  DECERR), one pulse each occurrence.
gys_regs (APB, core and lane)
-----------------------------

.. code-block:: systemverilog

   module gys_regs #(
     parameter int unsigned NUM_LANES = 8,
     parameter int unsigned NUM_VCS = 8,
     parameter int unsigned REPLAY_DEPTH = 64,
     parameter int unsigned RXBUF_BYTES = 32768,
     parameter int unsigned TRACE_DEPTH = 2048,
     parameter int unsigned NUM_COUNTERS = 64,
     parameter int unsigned DESKEW_DEPTH = 16
   ) (
     // Clocks and resets (block reset synchronized per domain; link resets)
     input  logic                         i_clk_apb,
     input  logic                         i_rst_apb_n,
     input  logic                         i_clk_core,
     input  logic                         i_rst_core_n,
     input  logic                         i_link_rst_core_n,
     input  logic                         i_clk_lane,
     input  logic                         i_rst_lane_n,
     input  logic                         i_link_rst_lane_n,
     // APB4 slave (APB domain)
     input  logic                         i_apb_psel,
     input  logic                         i_apb_penable,
     input  logic                         i_apb_pwrite,
     input  gys_reg_pkg::reg_addr_t       i_apb_paddr,
     input  gys_reg_pkg::reg_data_t       i_apb_pwdata,
     input  logic [3:0]                   i_apb_pstrb,
     input  logic [2:0]                   i_apb_pprot,
     output logic                         o_apb_pready,
     output gys_reg_pkg::reg_data_t       o_apb_prdata,
     output logic                         o_apb_pslverr,
     // Register bus to gys_dbg (DBG block), core domain
     output logic                         o_dbg_req_valid,
     output gys_reg_pkg::reg_req_t        o_dbg_req,
     input  logic                         i_dbg_rsp_valid,
     input  gys_reg_pkg::reg_rsp_t        i_dbg_rsp,
     // Register bus to gys_sb (SB block), core domain
     output logic                         o_sb_req_valid,
     output gys_reg_pkg::reg_req_t        o_sb_req,
     input  logic                         i_sb_rsp_valid,
     input  gys_reg_pkg::reg_rsp_t        i_sb_rsp,
     // Register bus to gys_sb (REMOTE window, address bit 15 set), core domain
     output logic                         o_win_req_valid,
     output gys_reg_pkg::reg_req_t        o_win_req,
     input  logic                         i_win_rsp_valid,
     input  gys_reg_pkg::reg_rsp_t        i_win_rsp,
     // Remote accesses from the far end (from gys_sb), core domain
     input  logic                         i_rmt_req_valid,
     output logic                         o_rmt_req_ready,
     input  gys_reg_pkg::reg_req_t        i_rmt_req,
     output logic                         o_rmt_rsp_valid,
     output gys_reg_pkg::reg_rsp_t        o_rmt_rsp,
     // Applied tuning values: core domain, then lane domain
     output gys_pkg::qos_cfg_t            o_qos_cfg,
     output gys_pkg::pack_cfg_t           o_pack_cfg,
     output gys_pkg::credit_cfg_t         o_credit_cfg,
     input  logic                         i_ts_wrap,
     output gys_pkg::replay_cfg_t         o_replay_cfg,
     output gys_pkg::lane_cfg_t           o_lane_cfg,
     // Receive mode (RX_CTRL.CUT_THROUGH, link reset): lane domain, then core domain
     output gys_pkg::rx_mode_e            o_rx_mode,
     output logic                         o_cut_thru,
     // Status: lane domain, then core domain
     input  gys_reg_pkg::lane_status_t    i_lane_status,
     input  gys_reg_pkg::core_status_t    i_core_status,
     output logic [NUM_VCS-1:0]           o_frame_err_clr,
     // Link controls (lane domain)
     output logic                         o_sw_retrain,
     output logic                         o_clear_failed,
     output logic [NUM_PHY-1:0]           o_force_fail,
     output logic                         o_link_disable,
     // Events and interrupt causes: lane domain, then core domain
     input  gys_evt_pkg::evt_lane_t       i_evt_lane,
     // PRBS wrong-bit counts per physical lane and their clear (lane domain, gys_pcs)
     output logic [NUM_PHY-1:0]           o_prbs_cnt_clr,
     input  logic [NUM_PHY-1:0]           i_prbs_cnt_busy,
     input  logic [NUM_PHY-1:0][15:0]     i_prbs_cnt,
     input  gys_evt_pkg::evt_core_t       i_evt_core,
     input  gys_reg_pkg::dbg_irq_t        i_dbg_irq,
     input  gys_reg_pkg::sb_irq_t         i_sb_irq,
     // Injection hooks: lane domain
     output logic                         o_inj_flit_crc,
     output logic                         o_inj_seq,
     output logic                         o_inj_ack_drop,
     output logic                         o_inj_nack_drop,
     output logic [NUM_PHY-1:0]           o_inj_bit_flip,
     output logic [6:0]                   o_inj_bit,
     output logic [NUM_PHY-1:0]           o_inj_prbs_err,
     // FEC symbol injection, lane domain: pulse, and its fields held until the next pulse
     output logic                         o_inj_fec,
     output logic [2:0]                   o_inj_fec_lane,
     output logic [7:0]                   o_inj_fec_pos,
     output logic [4:0]                   o_inj_fec_count,
     output logic [7:0]                   o_inj_fec_val,
     // Injection hooks: core domain
     output logic [NUM_VCS-1:0]           o_inj_poison,
     output logic                         o_inj_sb_crc,
     // Interrupts and this end's raw causes (core domain)
     output logic                         o_irq_err,
     output logic                         o_irq_link,
     output logic                         o_irq_dbg,
     output gys_reg_pkg::irq_vec_t        o_irq_raw
   );

* APB4: PREADY in the first access cycle for GEN, TUNE, TSTAB and INJ and for unmapped
  addresses; STATUS, IRQ, DBG, SB and REMOTE accesses wait (PREADY low) until the core domain
  answers. The address is decoded in the setup cycle.
* Register bus ports (``o_dbg_*``, ``o_sb_*``, ``o_win_*``): a single-cycle request strobe, only
  to a port with no request outstanding; one single-cycle answer each, one or more cycles later.
  The window and the SB block are separate ports so that a window access waiting for the far
  end never holds back a remote access to the SB block; gys_sb answers each port independently.
* Remote port: valid/ready request (held until accepted), one request at a time, one
  ``o_rmt_rsp_valid`` strobe per request in order; addresses at or above 0x8000 answer an
  error.
* Tuning values: the applied set, reset values those of ``gys_pkg::*_cfg_default`` (per VC and
  lane fields above the configuration's count are zero). *Link reset* fields change only while
  that domain's link reset is low; ``ts_table`` changes at ``i_ts_wrap`` or while the table is
  disabled.
* Receive mode: ``o_rx_mode`` (to gys_rx_check's ``i_rx_mode``) is RX_CTRL.CUT_THROUGH latched
  during the lane link reset; ``o_cut_thru`` (to gys_rx_buf's ``i_cut_thru``) is that latched
  value crossed into the core domain and taken during the core link reset and the two core
  cycles after it, so both units run the mode of the link reset that ended last
  (``LINK_STATUS[16]`` reads ``o_cut_thru``).
* ``i_lane_status``, ``i_evt_lane``: lane clock; ``i_core_status``, ``i_evt_core``,
  ``i_dbg_irq``, ``i_sb_irq``: core clock, single-cycle pulses for causes.
* PRBS_ERR_CNT[p] reads ``i_prbs_cnt[p]`` (gys_pcs's ``o_prbs_cnt``); a clearing write pulses
  ``o_prbs_cnt_clr[p]`` and completes once ``i_prbs_cnt_busy[p]`` has fallen and the cleared
  count has reached the core domain.
* Link controls and injection hooks are single-cycle pulses in their domain (``o_link_disable``
  a level); ``o_inj_bit`` is valid with ``o_inj_bit_flip``; ``o_frame_err_clr`` pulses per VC.
* ``o_inj_fec`` (INJ_CTRL kind 8, to gys_fec's ``i_inj_req``): ``o_inj_fec_lane`` (logical
  lane), ``o_inj_fec_pos`` (first lane byte), ``o_inj_fec_count`` (1 to 16 bytes) and
  ``o_inj_fec_val`` (XOR value, nonzero) are the INJ_FEC fields already mapped (count 0 as 1,
  above 16 as 16, value 0 as 0x01); they load with the pulse and hold until the next one
  (reset: lane 0, byte 0, count 1, value 0x01).
* Interrupt outputs are registered levels, high while their STATUS register is not zero.

Low-power ports (planned, not built)
------------------------------------

The ports each unit gains for the low-power link state (Low-power link state page). They are
specified, not yet in the RTL: the declarations above stay as the RTL has them until the state
is built. Types named here are to be added to ``gys_pkg``: ``lp_state_e`` (3 bits),
``lp_exit_e`` (3 bits), ``lp_ref_e`` (3 bits), ``lp_fields_t`` (slot 1 of a low-power flit),
``lp_epoch_t`` (``LP_EPOCH_W`` = 8 bits), ``ckind_e`` values ``CK_LP_REQ`` = 6, ``CK_LP_ACC``
= 7, ``CK_LP_REF`` = 8, ``ltx_mode_e`` value ``LTX_EOT`` = 5, ``btype_e`` value ``BT_EOT`` =
8'hFF with ``EOT_PATTERN`` and ``eot_blk_t``, ``retrain_cause_e`` value ``RC_LP_EXIT`` = 14.
Levels that cross a domain pass a ``gys_sync`` at the receiving unit's boundary in the top
level; pulses a ``gys_pulse_sync``; the epoch a ``gys_bus_sync``.

==============  ==========================  ===  ======  ===========================================
Unit            Port                        Dir  Domain  Meaning
==============  ==========================  ===  ======  ===========================================
gys_train       ``i_lp_cfg``                in   lane    ``LP_CTRL``: ``en``, ``idle_en`` (levels)
gys_train       ``i_lp_enter``              in   lane    software entry command (pulse)
gys_train       ``i_lp_exit``               in   lane    software exit command (pulse)
gys_train       ``i_lp_idle_req``           in   lane    the idle timer asks for the state (level,
                                                         gys_tx_qos ``o_lp_idle_req`` synchronized)
gys_train       ``i_lp_core_idle``          in   lane    grants stopped, no grant pending, packer
                                                         empty (level, synchronized)
gys_train       ``i_lp_msg_pending``        in   lane    traffic queued: gys_tx_qos
                                                         ``o_ingress_busy`` synchronized
gys_train       ``i_tx_idle``               in   lane    gys_replay ``o_tx_idle``
gys_train       ``i_rx_lp_valid``,          in   lane    a good low-power flit received: its kind
                ``i_rx_lp_kind``,                        (``ckind_e``) and ``lp_fields_t``
                ``i_rx_lp_fields``
gys_train       ``i_lp_flit_sent``          in   lane    gys_replay started the low-power flit
                                                         asked for (pulse)
gys_train       ``i_tx_eot_sent``           in   lane    gys_mlane sent the EOT blocks (pulse)
gys_train       ``i_rx_eot``                in   lane    gys_mlane saw a good EOT at the aligned pop
                                                         (pulse)
gys_train       ``i_sb_wake_valid``,        in   lane    a sideband wake packet and its epoch (pulse
                ``i_sb_wake_epoch``                      with a held value)
gys_train       ``o_lp_flit_valid``,        out  lane    a low-power flit to send (level until
                ``o_lp_flit_kind``,                      ``i_lp_flit_sent``), its kind and fields
                ``o_lp_flit_fields``
gys_train       ``o_lp_hold``               out  lane    stop granting (to gys_tx_qos, synchronized)
gys_train       ``o_lp_flush``              out  lane    close the open flit now (to gys_flit_pack,
                                                         synchronized)
gys_train       ``o_lp_quiet``              out  lane    in S_LP_EOT after the framer stopped, in
                                                         S_LP_IDLE and in the exit (to gys_credit,
                                                         synchronized: credit timer held)
gys_train       ``o_lp_active``             out  lane    LP state ACTIVE with the lanes up (to
                                                         gys_tx_qos, synchronized: the idle timer
                                                         may run)
gys_train       ``o_tx_elec_idle``          out  lane    per physical lane (``NUM_LANES+1``):
                                                         electrical idle asked (to gys_pcs)
gys_train       ``o_tx_clk_en``             out  lane    enable of the transmit clock gates
                                                         (register, reset 1)
gys_train       ``o_rx_eot_en``             out  lane    EOT is recognized (to gys_mlane)
gys_train       ``o_lp_rx_quiet``           out  lane    per physical lane: its receive events are
                                                         masked (top level, ``evt_lane_t``)
gys_train       ``o_sb_wake_req``,          out  lane    ask gys_sb for a wake packet (pulse) with
                ``o_sb_wake_epoch``                      the stay's epoch (held)
gys_train       ``o_lp_state``,             out  lane    status: ``lp_state_e``, ``lp_exit_e`` of
                ``o_lp_last_exit``,                      the last exit, ``lp_ref_e`` of the last
                ``o_lp_last_refusal``,                   refusal and whether the far end gave it,
                ``o_lp_refusal_far``,                    the cause of the last entry, the epoch
                ``o_lp_last_entry``,
                ``o_lp_epoch``
gys_train       ``o_lp_exit_valid``,        out  lane    exit time sample at lanes up after an exit
                ``o_lp_exit_time``                       (pulse, 16 bits, lane cycles, saturating)
gys_train       ``o_evt_lp``                out  lane    16 single-cycle pulses, group ``EVG_LP``
                                                         index *k*
gys_replay      ``i_lp_flit_valid``,        in   lane    a low-power flit to send, after CK_INIT and
                ``i_lp_flit_kind``,                      before ACK and credit flits
                ``i_lp_flit_fields``
gys_replay      ``o_lp_flit_sent``          out  lane    it started (pulse, one cycle after the
                                                         decision)
gys_replay      ``o_tx_idle``               out  lane    no body offered, in the pipeline or in the
                                                         stage, nothing outstanding, no replay, no
                                                         NACK pending (registered)
gys_replay      ``i_tx_clk_en``,            in   lane    clock gate of the send path (prep, tx,
                ``i_test_en``                            replay RAM)
gys_rx_check    ``o_rx_lp_valid``,          out  lane    a good CK_LP_REQ, CK_LP_ACC or CK_LP_REF
                ``o_rx_lp_kind``,                        received (pulse, with the decision) and its
                ``o_rx_lp_fields``                       slot 1; malformed ones are bad control
                                                         flits
gys_mlane       ``i_rx_eot_en``             in   lane    recognize EOT (otherwise a bad control
                                                         block)
gys_mlane       ``o_tx_eot_sent``           out  lane    the EOT blocks of ``LTX_EOT`` left (pulse)
gys_mlane       ``o_rx_eot``                out  lane    good EOT at the aligned pop (pulse); the
                                                         deskew stops, no alignment-loss event
gys_mlane       ``i_tx_clk_en``,            in   lane    clock gate of the transmit side
                ``i_test_en``
gys_fec         ``i_tx_clk_en``,            in   lane    clock gate of the encoder
                ``i_test_en``
gys_pcs         ``i_tx_elec_idle``          in   lane    electrical idle asked for this lane
gys_pcs         ``o_phy_tx_elec_idle``      out  lane    to the PHY, registered with
                                                         ``o_phy_tx_data`` (1 lane cycle)
gys_pcs         ``i_tx_clk_en``,            in   lane    clock gate of the transmit side
                ``i_test_en``
gys_tx_qos      ``i_lp_hold``               in   core    grant nothing new (level)
gys_tx_qos      ``i_lp_active``             in   core    the idle timer may run (level)
gys_tx_qos      ``i_lp_idle_en``            in   core    ``LP_CTRL.EN`` and ``IDLE_EN`` (level)
gys_tx_qos      ``i_link_tx_idle``          in   core    gys_replay ``o_tx_idle`` synchronized
gys_tx_qos      ``i_pack_empty``            in   core    gys_flit_pack ``o_empty``
gys_tx_qos      ``o_ingress_busy``          out  core    a beat in any ingress queue (registered)
gys_tx_qos      ``o_grant_idle``            out  core    no grant pending on the message ports
gys_tx_qos      ``o_lp_idle_req``           out  core    the idle timer reached ``lp_idle_cycles``
                                                         (level until the condition breaks)
gys_flit_pack   ``i_lp_flush``              in   core    close the open flit as soon as no message
                                                         is in the stages
gys_flit_pack   ``o_empty``                 out  core    no message, open flit or unsent row
gys_credit      ``i_lp_quiet``              in   core    hold the credit timer and the threshold
                                                         request; counts unchanged
gys_sb          ``i_lp_wake_req``,          in   core    send a wake packet (type LP_WAKE) with the
                ``i_lp_wake_epoch``                      epoch; dropped while the sideband is down
gys_sb          ``o_lp_wake_valid``,        out  core    a wake packet received (pulse) and its
                ``o_lp_wake_epoch``                      epoch
gys_dbg         ``i_lp_exit_valid``,        in   lane    exit time samples: ``LP_EXIT_TIME`` last
                ``i_lp_exit_time``                       and largest
gys_regs        ``o_lp_cfg``                out  lane    ``LP_CTRL`` (levels), also crossed to core
                                                         for gys_tx_qos
gys_regs        ``o_lp_enter``,             out  lane    ``CMD.LP_ENTER``, ``CMD.LP_EXIT`` (pulses)
                ``o_lp_exit``
==============  ==========================  ===  ======  ===========================================

Type and field changes: ``gys_pkg::qos_cfg_t`` gains ``lp_idle_cycles`` (24 bits,
``LP_IDLE_TIMER``); ``gys_reg_pkg::lane_status_t`` gains the LP status fields of gys_train;
``gys_reg_pkg::irq_vec_t`` gains link cause 8 (``IRQ_LINK_W`` = 9; the sideband EVENT payload,
38 bits, holds the 33 bits); ``gys_sb_pkg::sb_evt_t`` gains ``wake_tx`` and ``wake_rx``;
``gys_evt_pkg::evt_lane_t`` gains ``lp`` (16 bits, group ``EVG_LP``) and ``evt_core_t``
``sb_wake_tx`` and ``sb_wake_rx``. The top level (``gys_c2c``) gains ``o_phy_tx_elec_idle`` per
physical lane and ``i_test_en`` (integration page).
