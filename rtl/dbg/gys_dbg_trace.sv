// gys_dbg_trace: trace capture of gys_dbg: capture mask, trigger, capture FIFO, one entry
//                per cycle into the trace RAM, pre- and post-trigger accounting.
//
// Function: T1 registers the masked event vector of a cycle with its context and timestamp,
//           and the trigger compare. A vector with a captured event, or with a trigger marker
//           (bit 0, code EVT_NONE, never an event), enters a CAP_DEPTH-deep FIFO of vectors;
//           a vector meeting a full FIFO is dropped and its events are added to the dropped
//           count (the marker then waits for the next vector). The serializer takes the head
//           vector and writes one entry per cycle, lowest code first, with no gap between
//           vectors. Armed: the ring keeps the newest pre_eff entries; the marker entry moves to
//           triggered; post_eff entries later, done. pre_eff = min(PRE, DEPTH-1), post_eff =
//           min(POST, DEPTH-1-pre_eff), taken at the arm, so the held entries never overlap.
// Latency:  i_ev to the FIFO 1 cycle, FIFO to the serializer 1, entry to the RAM write 1.
// Handshakes: commands are single-cycle pulses; the RAM write port takes every write.
module gys_dbg_trace #(
    parameter int unsigned TRACE_DEPTH = 2048,
    parameter int unsigned CAP_DEPTH = 10,
    parameter int unsigned NUM_VCS = 8,
    parameter int unsigned NUM_LANES = 8,
    localparam int unsigned IDX_W = $clog2(TRACE_DEPTH)
) (
    // Clock and reset, core domain
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    // Event vector and contexts of the same cycle (registered by gys_dbg)
    input  gys_dbg_pkg::ev_vec_t                     i_ev,
    input  gys_dbg_pkg::ev_slots_t                   i_slots,
    input  gys_evt_pkg::trace_ctx_lane_t             i_ctx_lane,
    input  gys_evt_pkg::trace_ctx_core_t             i_ctx_core,
    // Configuration
    input  gys_dbg_pkg::trace_mask_t                 i_mask,
    input  gys_evt_pkg::evt_code_t                   i_trig_code,
    input  gys_evt_pkg::evt_code_t                   i_trig_cmask,
    input  logic                                     i_trig_code_en,
    input  logic                                     i_trig_cnt_en,
    input  logic                         [     15:0] i_pre,
    input  logic                         [     15:0] i_post,
    input  logic                                     i_thr_hit,
    // Commands, single-cycle pulses
    input  logic                                     i_arm,
    input  logic                                     i_sw_trig,
    input  logic                                     i_stop,
    input  logic                                     i_drain_active,  // an arm is ignored
    // Status
    output gys_reg_pkg::trace_state_e                o_state,
    output logic                         [  IDX_W:0] o_held,
    output logic                                     o_wrapped,
    output logic                         [     31:0] o_dropped,
    output logic                         [IDX_W-1:0] o_trig_idx,
    output logic                         [IDX_W-1:0] o_start_idx,
    // Trace RAM write port
    output logic                                     o_wr_en,
    output logic                         [IDX_W-1:0] o_wr_idx,
    output gys_dbg_pkg::trace_entry_t                o_wr_data,
    // Interrupt causes, pulses
    output logic                                     o_irq_trigger,
    output logic                                     o_irq_done
);
  import gys_dbg_pkg::*;
  import gys_evt_pkg::*;
  import gys_reg_pkg::trace_state_e;
  import gys_reg_pkg::TRACE_IDLE;
  import gys_reg_pkg::TRACE_ARMED;
  import gys_reg_pkg::TRACE_TRIGGERED;
  import gys_reg_pkg::TRACE_DONE;

  localparam int unsigned TSH_W = 8;  // timestamp epochs kept to mark a wrap
  localparam int unsigned CHUNK_CNT_W = $clog2(EV_CHUNK + 1);

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [IDX_W:0] held_t;
  typedef logic [EV_CHUNK-1:0] chunk_t;
  typedef logic [3:0] bit_idx_t;
  typedef logic [4:0] chunk_idx_t;

  // The codes that can fire in this configuration and belong to a trace group, and bit 0 for
  // the trigger marker: the capture FIFO stores only these bits of a vector (a constant
  // selection, wiring only). The SLOTS_IN bits are not stored either: a SLOTS_IN event is a
  // nonzero slot count, so the count carried beside the vector (zeroed when its code is not
  // captured) gives the bit back at the FIFO's output.
  function automatic ev_vec_t cap_live();
    ev_vec_t v;
    v = ev_vec('1, '1, NUM_VCS, NUM_LANES);
    for (int c = 0; c < EV_N; c++) begin
      if ((trace_group(c) == TRG_NONE) || is_slot_code(c)) v[c] = 1'b0;
    end
    v[0] = 1'b1;
    return v;
  endfunction

  localparam ev_vec_t CAP_LIVE = cap_live();
  localparam int unsigned CAP_N = $countones(CAP_LIVE);

  typedef logic [CAP_N-1:0] cap_bits_t;
  typedef logic [CAP_N-1:0][EVT_CODE_W-1:0] cap_tab_t;

  function automatic cap_tab_t cap_table();
    cap_tab_t    t;
    int unsigned n;
    t = '0;
    n = 0;
    for (int c = 0; c < EV_N; c++) begin
      if (CAP_LIVE[c]) begin
        t[n] = EVT_CODE_W'(c);
        n++;
      end
    end
    return t;
  endfunction

  localparam cap_tab_t CAP_TAB = cap_table();

  function automatic cap_bits_t cap_pack(ev_vec_t v);
    cap_bits_t r;
    for (int i = 0; i < CAP_N; i++) r[i] = v[CAP_TAB[i]];
    return r;
  endfunction

  function automatic ev_vec_t cap_unpack(cap_bits_t r);
    ev_vec_t v;
    v = '0;
    for (int i = 0; i < CAP_N; i++) v[CAP_TAB[i]] = r[i];
    return v;
  endfunction

  // The vector the serializer works on.
  typedef struct packed {
    ev_vec_t          bits;      // bit 0: trigger marker
    ev_slots_t        slots;
    trace_ctx_lane_t  ctx_lane;
    trace_ctx_core_t  ctx_core;
    logic [TSH_W-1:0] ts_hi;
    logic [TS_W-1:0]  ts;
    logic [2:0]       cause;     // trigger causes (TC_*) of the marker
  } vec_t;

  // A vector waiting in the capture FIFO: the same with the live codes only.
  typedef struct packed {
    cap_bits_t        bits;
    ev_slots_t        slots;
    trace_ctx_lane_t  ctx_lane;
    trace_ctx_core_t  ctx_core;
    logic [TSH_W-1:0] ts_hi;
    logic [TS_W-1:0]  ts;
    logic [2:0]       cause;
  } cap_vec_t;

  localparam held_t DEPTH_M1 = held_t'(TRACE_DEPTH - 1);

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!(gys_cfg_pkg::is_pow2(
          TRACE_DEPTH
      ) && (TRACE_DEPTH >= 16) && (TRACE_DEPTH <= 4096))) begin : g_bad_param
    $error("gys_dbg_trace: TRACE_DEPTH must be a power of two, 16..4096");
  end
  if (!(CAP_DEPTH >= 2)) begin : g_bad_cap
    $error("gys_dbg_trace: CAP_DEPTH must be at least 2");
  end
  // The capture FIFO is a flop array: within the flow's 4,096 bits, above which arrays go to
  // RAM macros behind the wrappers.
  if (CAP_DEPTH * $bits(cap_vec_t) > 4096) begin : g_bad_cap_bits
    $error("gys_dbg_trace: capture FIFO storage above 4,096 bits");
  end
  // An entry's count field holds a slot count (up to 5); the FEC symbol counts (up to 8) are
  // counted, never traced.
  if (trace_group(SYM_CODE_BASE) != TRG_NONE) begin : g_bad_sym_trace
    $error("gys_dbg_trace: FEC_SYM codes in a trace group, their count exceeds the entry field");
  end

  // Constant per-code tables: the codes of each capture group, the codes with each code bit
  // set. The mask and the trigger compare are then a few wide AND/OR terms.
  typedef ev_vec_t [gys_evt_pkg::NUM_TRACE_GROUPS-1:0] grp_tab_t;
  typedef ev_vec_t [EVT_CODE_W-1:0] bit_tab_t;

  function automatic grp_tab_t grp_table();
    grp_tab_t t;
    t = '0;
    for (int c = 1; c < EV_N; c++) begin
      if (trace_group(c) != TRG_NONE) t[trace_group(c)][c] = 1'b1;
    end
    return t;
  endfunction

  function automatic bit_tab_t bit_table();
    bit_tab_t t;
    for (int b = 0; b < EVT_CODE_W; b++) begin
      for (int c = 0; c < EV_N; c++) t[b][c] = c[b];
    end
    return t;
  endfunction

  localparam grp_tab_t GRP_TAB = grp_table();
  localparam bit_tab_t BIT_TAB = bit_table();

  function automatic ev_vec_t group_mask(trace_mask_t mask);
    ev_vec_t m;
    m = '0;
    for (int g = 0; g < gys_evt_pkg::NUM_TRACE_GROUPS; g++) if (mask[g]) m |= GRP_TAB[g];
    return m;
  endfunction

  function automatic ev_vec_t code_match(evt_code_t code, evt_code_t cmask);
    ev_vec_t m;
    m = '1;
    m[0] = 1'b0;
    for (int b = 0; b < EVT_CODE_W; b++) begin
      if (cmask[b]) m &= code[b] ? BIT_TAB[b] : ~BIT_TAB[b];
    end
    return m;
  endfunction

  function automatic bit_idx_t ffs16(chunk_t v);
    bit_idx_t r;
    r = '0;
    for (int i = EV_CHUNK - 1; i >= 0; i--) if (v[i]) r = bit_idx_t'(i);
    return r;
  endfunction

  function automatic chunk_idx_t ffs32(logic [EV_CHUNKS-1:0] v);
    chunk_idx_t r;
    r = '0;
    for (int i = EV_CHUNKS - 1; i >= 0; i--) if (v[i]) r = chunk_idx_t'(i);
    return r;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  trace_state_e state_r;
  trace_state_e state_nxt;
  logic capturing;
  logic [TS_W-1:0] ts_lo_r;
  logic [TSH_W-1:0] ts_hi_r;
  ev_vec_t t1_cap_r;
  logic t1_any_r;
  logic t1_match_r;
  ev_slots_t t1_slots_r;
  trace_ctx_lane_t t1_ctx_lane_r;
  trace_ctx_core_t t1_ctx_core_r;
  logic [TS_W-1:0] t1_ts_r;
  logic [TSH_W-1:0] t1_ts_hi_r;
  logic trig_now;
  logic [2:0] trig_cause;
  logic [2:0] pend_cause_r;
  logic [2:0] pend_cause_nxt;
  logic marker_sent_r;
  logic marker_sent_nxt;
  cap_vec_t push_vec;
  logic push_want;
  logic fifo_ready;
  logic fifo_valid;
  logic fifo_pop;
  logic fifo_flush;
  cap_vec_t fifo_head;
  vec_t fifo_head_vec;  // the head with the full code vector
  logic drop;
  logic [EV_CHUNKS-1:0][CHUNK_CNT_W-1:0] drop_cnt_r;
  logic [9:0] drop_sum_r;
  logic [31:0] dropped_r;
  logic [31:0] dropped_nxt;
  // Serializer
  logic cur_valid_r;
  logic cur_valid_nxt;
  vec_t cur_r;
  vec_t cur_nxt;
  chunk_t [EV_CHUNKS-1:0] cur_chunks;
  logic [EV_CHUNKS-1:0] cur_nz;
  logic [EV_CHUNKS-1:0] cur_multi_chunk;
  logic cur_multi;
  chunk_idx_t sel_chunk;
  bit_idx_t sel_bit;
  evt_code_t emit_code;
  logic emit;
  logic emit_marker;
  // Ring accounting
  idx_t wp_r;
  held_t held_r;
  held_t held_nxt;
  held_t pre_eff_r;
  held_t post_eff_r;
  held_t post_cnt_r;
  held_t post_cnt_nxt;
  held_t writes_r;  // since the arm, saturating at DEPTH
  logic wrapped_r;
  idx_t trig_idx_r;
  idx_t start_idx_r;
  logic [TSH_W-1:0] last_ts_hi_r;
  // Entry write stage
  logic w_en_r;
  idx_t w_idx_r;
  trace_entry_t w_entry_r;
  trace_entry_t entry;
  logic irq_trig_r;
  logic irq_done_r;

  logic [$clog2(CAP_DEPTH+1)-1:0] fifo_level;
  logic unused_level;

  assign capturing = (state_r == TRACE_ARMED) || (state_r == TRACE_TRIGGERED);

  // ---------------------------------------------------------------------------------------
  // Timestamp: 32-bit core-cycle count; the epoch byte above it takes the wrap in the same
  // cycle from a parallel all-ones detect, so no adder is wider than 32 bits.
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ts_lo_r <= '0;
      ts_hi_r <= '0;
    end else begin
      ts_lo_r <= ts_lo_r + 1'b1;
      if (&ts_lo_r) ts_hi_r <= ts_hi_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // T1: masked vector, trigger compare, context and timestamp of the cycle
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t1_any_r   <= 1'b0;
      t1_match_r <= 1'b0;
      t1_cap_r   <= '0;
    end else begin
      t1_cap_r   <= i_ev & group_mask(i_mask);
      t1_any_r   <= |(i_ev & group_mask(i_mask));
      t1_match_r <= |(i_ev & code_match(i_trig_code, i_trig_cmask));
    end
  end

  always_ff @(posedge i_clk) begin
    t1_slots_r    <= i_slots;
    t1_ctx_lane_r <= i_ctx_lane;
    t1_ctx_core_r <= i_ctx_core;
    t1_ts_r       <= ts_lo_r;
    t1_ts_hi_r    <= ts_hi_r;
  end

  // ---------------------------------------------------------------------------------------
  // Trigger: a cause while armed puts a marker into the next vector that enters the FIFO
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_trig
    trig_cause          = pend_cause_r;
    trig_cause[TC_SW]   = trig_cause[TC_SW] || i_sw_trig;
    trig_cause[TC_CODE] = trig_cause[TC_CODE] || (i_trig_code_en && t1_match_r);
    trig_cause[TC_CNT]  = trig_cause[TC_CNT] || (i_trig_cnt_en && i_thr_hit);
    trig_now            = (state_r == TRACE_ARMED) && !marker_sent_r && (trig_cause != '0);
  end

  always_comb begin : c_push
    push_vec      = '0;
    push_vec.bits = cap_pack({t1_cap_r[EV_N-1:1], trig_now});
    for (int v = 0; v < gys_cfg_pkg::MAX_VCS; v++) begin
      push_vec.slots[v] = t1_cap_r[SLOT_CODE_BASE+v] ? t1_slots_r[v] : '0;
    end
    push_vec.ctx_lane = t1_ctx_lane_r;
    push_vec.ctx_core = t1_ctx_core_r;
    push_vec.ts       = t1_ts_r;
    push_vec.ts_hi    = t1_ts_hi_r;
    push_vec.cause    = trig_now ? trig_cause : 3'b000;
    push_want         = capturing && (t1_any_r || trig_now);
    drop              = capturing && t1_any_r && !fifo_ready;
  end

  always_comb begin : c_marker
    pend_cause_nxt  = '0;
    marker_sent_nxt = marker_sent_r;
    if (trig_now && !fifo_ready) pend_cause_nxt = trig_cause;
    if (trig_now && fifo_ready) marker_sent_nxt = 1'b1;
    if (i_arm || !capturing) begin
      pend_cause_nxt  = '0;
      marker_sent_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_cause_r  <= '0;
      marker_sent_r <= 1'b0;
    end else begin
      pend_cause_r  <= pend_cause_nxt;
      marker_sent_r <= marker_sent_nxt;
    end
  end

  assign fifo_flush = i_arm || !capturing;

  gys_fifo #(
      .WIDTH($bits(cap_vec_t)),
      .DEPTH(CAP_DEPTH)
  ) u_cap_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (fifo_flush),
      .i_wr_valid(push_want),
      .o_wr_ready(fifo_ready),
      .i_wr_data (push_vec),
      .o_rd_valid(fifo_valid),
      .i_rd_ready(fifo_pop),
      .o_rd_data (fifo_head),
      .o_level   (fifo_level)
  );

  // ---------------------------------------------------------------------------------------
  // Dropped count: per-chunk counts of a dropped vector, their sum, then the add
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_arm) begin
      drop_cnt_r <= '0;
      drop_sum_r <= '0;
    end else begin
      for (int k = 0; k < EV_CHUNKS; k++) begin
        drop_cnt_r[k] <= drop ? CHUNK_CNT_W'($countones(t1_cap_r[k*EV_CHUNK+:EV_CHUNK])) : '0;
      end
      drop_sum_r <= drop_total(drop_cnt_r);
    end
  end

  function automatic logic [9:0] drop_total(logic [EV_CHUNKS-1:0][CHUNK_CNT_W-1:0] cnt);
    logic [9:0] s;
    s = '0;
    for (int k = 0; k < EV_CHUNKS; k++) s = s + 10'(cnt[k]);
    return s;
  endfunction

  // Saturating add by the carry out: one 32-bit adder and a mux.
  always_comb begin : c_dropped
    logic carry;
    {carry, dropped_nxt} = {1'b0, dropped_r} + 33'(drop_sum_r);
    if (carry) dropped_nxt = '1;
    if (i_arm) dropped_nxt = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) dropped_r <= '0;
    else dropped_r <= dropped_nxt;
  end

  // ---------------------------------------------------------------------------------------
  // Serializer: lowest set code of the current vector each cycle. "More than one left" comes
  // from the register directly (two nonzero chunks, or a chunk with two bits), in parallel
  // with the find, so the next vector loads in the cycle the last entry of this one leaves.
  // ---------------------------------------------------------------------------------------
  assign cur_chunks = cur_r.bits;

  always_comb begin : c_find
    for (int k = 0; k < EV_CHUNKS; k++) begin
      cur_nz[k]          = |cur_chunks[k];
      cur_multi_chunk[k] = |(cur_chunks[k] & (cur_chunks[k] - chunk_t'(1)));
    end
    cur_multi   = (|cur_multi_chunk) || (|(cur_nz & (cur_nz - 1'b1)));
    sel_chunk   = ffs32(cur_nz);
    sel_bit     = ffs16(cur_chunks[sel_chunk]);
    emit_code   = {sel_chunk, sel_bit};
    emit        = cur_valid_r && capturing;
    // The marker is bit 0, so the find returns its code exactly when that bit is set: taken
    // from the register, apart from the find, for the ring accounting behind it.
    emit_marker = emit && cur_chunks[0][0];
  end

  always_comb begin : c_head
    fifo_head_vec      = '0;
    fifo_head_vec.bits = cap_unpack(fifo_head.bits);
    for (int v = 0; v < gys_cfg_pkg::MAX_VCS; v++) begin
      fifo_head_vec.bits[SLOT_CODE_BASE+v] = (fifo_head.slots[v] != '0);
    end
    fifo_head_vec.slots    = fifo_head.slots;
    fifo_head_vec.ctx_lane = fifo_head.ctx_lane;
    fifo_head_vec.ctx_core = fifo_head.ctx_core;
    fifo_head_vec.ts_hi    = fifo_head.ts_hi;
    fifo_head_vec.ts       = fifo_head.ts;
    fifo_head_vec.cause    = fifo_head.cause;
  end

  always_comb begin : c_cur
    cur_nxt       = cur_r;
    cur_valid_nxt = cur_valid_r;
    fifo_pop      = 1'b0;
    if (emit && cur_multi) begin
      cur_nxt.bits[emit_code] = 1'b0;
    end else if (!cur_valid_r || emit) begin
      fifo_pop      = fifo_valid;
      cur_valid_nxt = fifo_valid;
      cur_nxt       = fifo_head_vec;
    end
    if (i_arm || !capturing || (state_nxt == TRACE_DONE)) cur_valid_nxt = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cur_valid_r <= 1'b0;
    else cur_valid_r <= cur_valid_nxt;
  end

  always_ff @(posedge i_clk) begin
    cur_r <= cur_nxt;
  end

  // ---------------------------------------------------------------------------------------
  // Entry of the emitted code (format on the debug unit's page)
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_entry
    entry         = '0;
    entry.ts      = cur_r.ts;
    entry.ts_wrap = (cur_r.ts_hi != last_ts_hi_r);
    entry.marker  = (emit_code == EVT_NONE);
    entry.lane    = is_lane_code(32'(emit_code));
    entry.code    = emit_code;
    entry.count   = 3'd1;
    if (emit_code == EVT_NONE) begin
      entry.count        = '0;
      entry.payload[2:0] = cur_r.cause;
    end else if (emit_code[8:3] == 6'(SLOT_CODE_BASE >> 3)) begin
      entry.count = cur_r.slots[emit_code[2:0]];
    end
    if (entry.lane) begin
      entry.payload[3:0] = emit_code[8] ? emit_code[3:0] : 4'd0;
      entry.payload[4+:$bits(trace_ctx_lane_t)] = cur_r.ctx_lane;
    end else if (is_vc_code(32'(emit_code))) begin
      entry.payload[3:0]  = {1'b0, emit_code[2:0]};
      entry.payload[14:4] = cur_r.ctx_core.credit_avail[emit_code[2:0]];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Trace state and ring accounting
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_state
    state_nxt    = state_r;
    held_nxt     = held_r;
    post_cnt_nxt = post_cnt_r;
    if (state_r == TRACE_ARMED && emit) begin
      if (emit_marker) begin
        state_nxt    = (post_eff_r == '0) ? TRACE_DONE : TRACE_TRIGGERED;
        held_nxt     = held_r + held_t'(1);
        post_cnt_nxt = '0;
      end else if (held_r < pre_eff_r) begin
        held_nxt = held_r + held_t'(1);
      end
    end else if (state_r == TRACE_TRIGGERED && emit) begin
      held_nxt     = held_r + held_t'(1);
      post_cnt_nxt = post_cnt_r + held_t'(1);
      if (post_cnt_nxt == post_eff_r) state_nxt = TRACE_DONE;
    end
    if (i_stop) state_nxt = TRACE_IDLE;
    if (i_arm && !i_drain_active) begin
      state_nxt = TRACE_ARMED;
      held_nxt  = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= TRACE_IDLE;
      held_r       <= '0;
      post_cnt_r   <= '0;
      wp_r         <= '0;
      writes_r     <= '0;
      wrapped_r    <= 1'b0;
      trig_idx_r   <= '0;
      pre_eff_r    <= '0;
      post_eff_r   <= '0;
      last_ts_hi_r <= '0;
    end else begin
      state_r    <= state_nxt;
      held_r     <= held_nxt;
      post_cnt_r <= post_cnt_nxt;
      if (emit) begin
        wp_r         <= wp_r + idx_t'(1);
        last_ts_hi_r <= cur_r.ts_hi;
        if (writes_r == held_t'(TRACE_DEPTH)) wrapped_r <= 1'b1;
        else writes_r <= writes_r + held_t'(1);
      end
      if (emit_marker && state_r == TRACE_ARMED) trig_idx_r <= wp_r;
      if (i_arm && !i_drain_active) begin
        writes_r <= '0;
        wrapped_r <= 1'b0;
        pre_eff_r <= (32'(i_pre) > 32'(DEPTH_M1)) ? DEPTH_M1 : held_t'(i_pre);
        post_eff_r <= (32'(i_post) > 32'(DEPTH_M1) - 32'(pre_clamp(
            i_pre
        ))) ? DEPTH_M1 - pre_clamp(
            i_pre
        ) : held_t'(i_post);
      end
    end
  end

  function automatic held_t pre_clamp(logic [15:0] p);
    return (32'(p) > 32'(DEPTH_M1)) ? DEPTH_M1 : held_t'(p);
  endfunction

  // Oldest entry held: the write pointer less the entries held (both after this cycle).
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) start_idx_r <= '0;
    else start_idx_r <= wp_r - idx_t'(held_r);
  end

  // ---------------------------------------------------------------------------------------
  // RAM write stage and interrupt causes
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_en_r     <= 1'b0;
      irq_trig_r <= 1'b0;
      irq_done_r <= 1'b0;
    end else begin
      w_en_r     <= emit;
      irq_trig_r <= emit_marker && (state_r == TRACE_ARMED);
      irq_done_r <= (state_nxt == TRACE_DONE) && (state_r != TRACE_DONE);
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      w_idx_r   <= wp_r;
      w_entry_r <= entry;
    end
  end

  assign unused_level  = ^fifo_level;
  assign o_wr_en       = w_en_r;
  assign o_wr_idx      = w_idx_r;
  assign o_wr_data     = w_entry_r;
  assign o_state       = state_r;
  assign o_held        = held_r;
  assign o_wrapped     = wrapped_r;
  assign o_dropped     = dropped_r;
  assign o_trig_idx    = trig_idx_r;
  assign o_start_idx   = start_idx_r;
  assign o_irq_trigger = irq_trig_r;
  assign o_irq_done    = irq_done_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The held entries never exceed the ring.
  a_held_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r <= held_t'(TRACE_DEPTH))
  else $error("gys_dbg_trace: more entries held than the ring has");

  // A trigger meeting a full FIFO stays pending: no marker is lost.
  a_marker_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      trig_now |-> fifo_ready || (pend_cause_nxt != '0))
  else $error("gys_dbg_trace: marker lost at a full FIFO");

  // Entries are written only while capturing, one per cycle.
  a_emit_capturing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) emit |-> capturing && cur_valid_r)
  else $error("gys_dbg_trace: entry written while not capturing");

  // A current vector always has a code left, and the marker is its lowest one.
  a_cur_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cur_valid_r |-> (cur_nz != '0))
  else $error("gys_dbg_trace: current vector with no code");

  a_marker_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      emit |-> (cur_chunks[0][0] == (emit_code == EVT_NONE)))
  else $error("gys_dbg_trace: marker bit and emitted code disagree");

  // A marker is written at most once per arm, and only while armed.
  a_marker_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) emit_marker |-> (state_r == TRACE_ARMED))
  else $error("gys_dbg_trace: second trigger marker");
`endif

endmodule
