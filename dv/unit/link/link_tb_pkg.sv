// link_tb_pkg: types, flit field helpers and classes of the link-layer testbench.
//
// Function: the testbench of two link ends (gys_replay and gys_rx_check each) joined back to
//           back by a flit-level channel. The field helpers decode flits by the flit format of
//           the specification (Flit format), independently of the design. Each class lives in
//           its own file, included here in dependency order.
// Latency:  none.
// Handshakes: none.
package link_tb_pkg;

  // ---------------------------------------------------------------------------------------
  // Geometry and plain types
  // ---------------------------------------------------------------------------------------
  localparam int unsigned FLIT_W = 2048;
  localparam int unsigned MAX_ROW_W = 512;
  localparam int unsigned MAX_SPR = 4;  // slot positions per row entry at the widest row
  localparam int unsigned MAX_VCS = 8;
  localparam int unsigned SEQ_MOD = 1024;
  localparam int unsigned CREDIT_MOD = 2048;
  localparam int unsigned HIST_DEPTH = 256;  // cycles of history kept for send-time checks

  typedef bit [FLIT_W-1:0] flit_t;
  typedef bit [MAX_ROW_W-1:0] row_t;
  typedef bit [MAX_VCS-1:0][10:0] credit_vec_t;

  // Flit classes seen on the channel.
  typedef enum int {
    FK_DATA,
    FK_NULL,
    FK_ACK,
    FK_NACK,
    FK_CREDIT,
    FK_INIT,
    FK_RESYNC,
    FK_BAD
  } fkind_e;

  // Run-time geometry of the configuration under test.
  typedef struct packed {
    int unsigned row_w;
    int unsigned rows;     // rows per flit
    int unsigned spr;      // slot positions per row entry
    int unsigned num_vcs;
    int unsigned depth;    // replay buffer, flits
    int unsigned lanes;
    bit [7:0]    cfg_id;
  } geom_t;

  // Outputs of one link end (gys_replay and gys_rx_check), sampled each cycle.
  typedef struct packed {
    bit                      body_ready;
    bit                      row_valid;
    row_t                    row_data;
    bit                      row_first;
    bit                      credit_flit_sent;
    credit_vec_t             credit_sent_cum;
    bit                      retrain_req;
    bit                      init_done;
    bit                      far_reset;
    bit [9:0]                outstanding;
    bit                      rtt_valid;
    bit [15:0]               rtt;
    bit                      evt_tx_data;
    bit                      evt_tx_ctrl;
    bit                      evt_replay;
    bit                      evt_replay_flit;
    bit                      evt_timer_expiry;
    bit                      evt_nack_sent;
    bit                      evt_nack_rcvd;
    bit                      evt_ack_sent;
    bit [3:0]                evt_inj;            // injection done: CRC, SEQ, ACK drop, NACK drop
    bit                      slot_valid;
    bit [MAX_SPR-1:0][5:0]   slot_tag;           // gys_pkg::slot_tag_t per position
    bit [MAX_SPR-1:0][127:0] slot_data;
    bit [3:0]                slot_ctl;           // gys_pkg::entry_ctl_t of the entry
    bit                      rx_ack_valid;
    bit [9:0]                rx_ack;
    bit                      rx_nack;
    bit                      rx_init_valid;
    bit [127:0]              rx_init;
    bit                      rx_other_valid;
    bit [9:0]                local_ack;
    bit                      local_acc;
    bit                      nack_req;
    credit_vec_t             fe_credit;
    bit                      evt_rx_data;
    bit                      evt_rx_ctrl;
    bit                      evt_crc_err;
    bit                      evt_seq_gap;
    bit                      evt_dup;
    bit                      evt_episode;
    bit                      evt_bad_ctrl;
    bit                      evt_bad_slot;
    bit                      evt_slot_overflow;
  } end_out_t;

  // Inputs of one link end, driven by the bench for the next cycle.
  typedef struct packed {
    bit          rst_n;            // link reset
    bit          blk_rst_n;        // block reset (gys_replay's EPOCH)
    bit          body_valid;
    row_t        body_data;
    bit          body_last;
    credit_vec_t credit_cum;
    bit          credit_flit_req;
    bit          lanes_up;
    bit          retrain;
    bit          row_ready;
    bit          rx_row_valid;
    row_t        rx_row_data;
    bit          rx_row_first;
    bit          slot_ready;
    bit          rx_mode;          // gys_pkg::rx_mode_e: 1 cut-through
    bit [15:0]   replay_timer;
    bit [3:0]    replay_limit;
    bit [5:0]    ack_coal_count;
    bit [15:0]   ack_coal_timer;
    bit          inj_crc;
    bit          inj_seq;
    bit          inj_ack_drop;
    bit          inj_nack_drop;
  } end_in_t;

  // ---------------------------------------------------------------------------------------
  // Flit field helpers (flit format page: header, slots, control-flit body)
  // ---------------------------------------------------------------------------------------
  function automatic int unsigned f_type(flit_t f);
    return int'(f[3:0]);
  endfunction

  function automatic bit f_poison(flit_t f);
    return f[4];
  endfunction

  function automatic int unsigned f_seq(flit_t f);
    return int'(f[14:5]);
  endfunction

  function automatic int unsigned f_ack(flit_t f);
    return int'(f[24:15]);
  endfunction

  function automatic int unsigned f_credit(flit_t f);
    return int'(f[35:25]);
  endfunction

  function automatic int unsigned f_kind(flit_t f);
    return int'(f[7:4]);
  endfunction

  function automatic bit [3:0] f_slot_code(flit_t f, int unsigned k);
    return f[36+4*k+:4];
  endfunction

  function automatic bit [127:0] f_slot(flit_t f, int unsigned k);
    return f[96+128*k+:128];
  endfunction

  function automatic int unsigned f_ctl_credit(flit_t f, int unsigned v);
    return int'(f[96+16*v+:11]);
  endfunction

  function automatic bit f_init_seen(flit_t f);
    return f[224];
  endfunction

  function automatic int unsigned f_init_epoch(flit_t f);
    return int'(f[232:225]);
  endfunction

  function automatic int unsigned f_init_cfg(flit_t f);
    return int'(f[240:233]);
  endfunction

  function automatic bit f_init_echo_valid(flit_t f);
    return f[241];
  endfunction

  function automatic int unsigned f_init_echo(flit_t f);
    return int'(f[249:242]);
  endfunction

  function automatic bit [31:0] f_crc_field(flit_t f);
    return f[2047:2016];
  endfunction

  // The fields a sender writes at send time (SEQ, ACK, CREDIT, CRC) cleared, leaving the body.
  function automatic flit_t f_body(flit_t f);
    flit_t b;
    b = f;
    b[35:5] = '0;
    b[2047:2016] = '0;
    return b;
  endfunction

  function automatic flit_t f_set_crc(flit_t f, bit [31:0] crc);
    flit_t b;
    b = f;
    b[2047:2016] = crc;
    return b;
  endfunction

  function automatic row_t f_row(flit_t f, int unsigned r, int unsigned row_w);
    row_t  x;
    flit_t s;
    s = f >> (r * row_w);
    x = s[MAX_ROW_W-1:0];
    if (row_w < MAX_ROW_W) x &= (row_t'(1) << row_w) - row_t'(1);
    return x;
  endfunction

  function automatic string kind_name(fkind_e k);
    case (k)
      FK_DATA: return "DATA";
      FK_NULL: return "NULL";
      FK_ACK: return "ACK";
      FK_NACK: return "NACK";
      FK_CREDIT: return "CREDIT";
      FK_INIT: return "INIT";
      FK_RESYNC: return "RESYNC";
      default: return "BAD";
    endcase
  endfunction

  function automatic int unsigned seq_add(int unsigned a, int signed d);
    return int'((int'(a) + d + 4 * SEQ_MOD) % SEQ_MOD);
  endfunction

  function automatic int unsigned seq_diff(int unsigned a, int unsigned b);
    return (a + SEQ_MOD - b) % SEQ_MOD;  // (a - b) mod 1024
  endfunction

  function automatic int unsigned cr_diff(int unsigned a, int unsigned b);
    return (a + CREDIT_MOD - b) % CREDIT_MOD;  // (a - b) mod 2048
  endfunction

  `include "link_crc.svh"
  `include "link_log.svh"
  `include "link_body_gen.svh"
  `include "link_channel.svh"
  `include "link_fec_dec.svh"
  `include "link_scoreboard.svh"
  `include "link_ct_mon.svh"
  `include "link_l2c_mon.svh"
  `include "link_ref_model.svh"
  `include "link_credit_src.svh"
  `include "link_env.svh"
  typedef class link_test_inj;
  typedef class link_test_fec;
  typedef class link_test_rt;
  typedef class link_test_ct;
  typedef class link_test_init;
  typedef class link_test_flush;
  `include "link_test.svh"
  `include "link_test_inj.svh"
  `include "link_test_fec.svh"
  `include "link_test_rt.svh"
  `include "link_test_ct.svh"
  `include "link_test_init.svh"
  `include "link_test_flush.svh"

endpackage
