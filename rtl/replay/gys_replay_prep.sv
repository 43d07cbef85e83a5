// gys_replay_prep: SEQ assignment and flit-body CRC ahead of the framer.
//
// Function:   takes flit bodies (ROWS_PER_FLIT rows) from the core-to-lane FIFO, writes the next
//             SEQ into row 0 and clears its ACK and CREDIT fields, computes the body CRC-32 over
//             the row (gys_crc32_row, two stages) and writes the CRC into the CRC field of the
//             last row. Finished rows go into a two-flit stage FIFO (flops). The framer later
//             adds ACK and CREDIT at send time through the linear part of the CRC, so no CRC
//             stage sits between a framer decision and the wire.
// Latency:    4 cycles from a body row taken to the row at the stage head (input register, two
//             CRC stages, FIFO write). A flit is offered (o_flit_avail) the cycle after its last
//             row is taken, before its rows reach the stage: each row arrives by its pop.
// Handshakes: i_body_valid/o_body_ready (AXI rules). The first row of a body is taken only when
//             the flits holding a SEQ (outstanding, staged, in the pipeline) are below
//             REPLAY_DEPTH. The stage is read by i_pop, one row per pop; the framer pops the
//             ROWS_PER_FLIT rows of a flit on consecutive issue cycles after o_flit_avail.
module gys_replay_prep #(
    parameter int unsigned ROW_W = 512,
    parameter int unsigned REPLAY_DEPTH = 64
) (
    // Clock and reset (link reset)
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Control: lanes up and link initialized; last acknowledged SEQ (window base)
    input  logic                      i_enable,
    input  gys_pkg::seq_t             i_ack_seq,
    // New flit bodies from the core-to-lane FIFO
    input  logic                      i_body_valid,
    output logic                      o_body_ready,
    input  logic          [ROW_W-1:0] i_body_data,
    input  logic                      i_body_last,
    // Stage head to the framer
    output logic                      o_flit_avail,
    input  logic                      i_pop,
    input  logic                      i_pop_first,
    output logic          [ROW_W-1:0] o_stage_data,
    // Status
    output gys_pkg::seq_t             o_seq_next
);

  import gys_pkg::*;

  localparam int unsigned ROWS_PER_FLIT = FLIT_W / ROW_W;
  localparam int unsigned ROW_IDX_W = $clog2(ROWS_PER_FLIT);
  localparam int unsigned STAGE_ROWS = 2 * ROWS_PER_FLIT;  // two flits of flops
  localparam int unsigned STAGE_CNT_W = $clog2(STAGE_ROWS + 1);
  localparam int unsigned FLIT_CNT_W = 2;  // 0..2 staged flits
  localparam int unsigned CRC_FIELD_LSB = ROW_W - CRC_W;
  localparam int unsigned PIPE_CYCLES = 4;  // take to the stage head: P1, P2, P3, FIFO write

  typedef logic [ROW_IDX_W-1:0] row_idx_t;
  typedef logic [STAGE_CNT_W-1:0] stage_cnt_t;
  typedef logic [FLIT_CNT_W-1:0] flit_cnt_t;

  localparam row_idx_t ROW_LAST = row_idx_t'(ROWS_PER_FLIT - 1);
  localparam stage_cnt_t STAGE_FULL = stage_cnt_t'(STAGE_ROWS);
  localparam seq_t DEPTH_SEQ = seq_t'(REPLAY_DEPTH);

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!((ROW_W >= 128) && (ROW_W <= MAX_ROW_W) && ((FLIT_W % ROW_W) == 0))) begin : g_bad_param
    $error("gys_replay_prep: ROW_W must divide the flit and lie in 128..512");
  end
  if (!(gys_cfg_pkg::is_pow2(
          REPLAY_DEPTH
      ) && (REPLAY_DEPTH >= 4) && (REPLAY_DEPTH <= 512))) begin : g_bad_depth
    $error("gys_replay_prep: REPLAY_DEPTH must be a power of two in 4..512");
  end
  if (!(ROWS_PER_FLIT >= PIPE_CYCLES)) begin : g_bad_cut
    $error("gys_replay_prep: a flit must have at least PIPE_CYCLES rows to be offered early");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  logic                   take;  // body row taken this cycle
  logic                   window_ok;  // a new SEQ fits the replay window
  seq_t                   committed;  // flits holding a SEQ and not yet acknowledged

  row_idx_t               in_row_r;  // row index of the next body row
  row_idx_t               in_row_nxt;
  seq_t                   seq_r;  // SEQ of the next body
  seq_t                   seq_nxt;
  stage_cnt_t             resv_r;  // rows in the pipeline and the stage
  stage_cnt_t             resv_nxt;
  flit_cnt_t              flits_r;  // complete flits in the pipeline and the stage
  flit_cnt_t              flits_nxt;

  // Pipeline: P1 input register, P2 and P3 follow the two CRC stages.
  logic                   p1_valid_r;
  logic                   p1_first_r;
  logic                   p1_last_r;
  logic       [ROW_W-1:0] p1_data_r;
  logic       [ROW_W-1:0] p1_data_nxt;
  logic                   p2_valid_r;
  logic                   p2_last_r;
  logic       [ROW_W-1:0] p2_data_r;
  logic                   p3_valid_r;
  logic                   p3_last_r;
  logic       [ROW_W-1:0] p3_data_r;

  logic                   crc_valid;
  logic                   crc_last;
  logic       [CRC_W-1:0] crc_val;

  logic                   stg_wr;
  logic                   stg_wr_ready;
  logic       [ROW_W-1:0] stg_wr_data;
  logic                   stg_rd_valid;
  logic                   stg_flush;
  stage_cnt_t             stg_level;

  // ---------------------------------------------------------------------------------------
  // Input acceptance and window
  // ---------------------------------------------------------------------------------------
  assign committed = seq_r - i_ack_seq - seq_t'(1);
  assign window_ok = (committed < DEPTH_SEQ);
  assign o_body_ready = i_enable && (resv_r != STAGE_FULL) && ((in_row_r != '0) || window_ok);
  assign take = i_body_valid && o_body_ready;

  always_comb begin : c_in_row
    in_row_nxt = in_row_r;
    seq_nxt    = seq_r;
    if (take) begin
      in_row_nxt = (in_row_r == ROW_LAST) ? '0 : in_row_r + row_idx_t'(1);
      if (in_row_r == ROW_LAST) begin
        seq_nxt = seq_r + seq_t'(1);
      end
    end
  end

  always_comb begin : c_resv
    resv_nxt = resv_r;
    case ({
      take, i_pop
    })
      2'b10:   resv_nxt = resv_r + stage_cnt_t'(1);
      2'b01:   resv_nxt = resv_r - stage_cnt_t'(1);
      default: resv_nxt = resv_r;
    endcase
  end

  // A flit counts from the cycle after its last row is taken, while its rows are still in the
  // pipeline: the pipeline never stalls, so row k reaches the stage head PIPE_CYCLES after its
  // take, and the framer, which pops row 0 at the earliest in the first cycle the flit counts
  // and row k k cycles later, finds every row there when ROWS_PER_FLIT >= PIPE_CYCLES.
  always_comb begin : c_flits
    logic add;
    logic sub;
    add = take && (in_row_r == ROW_LAST);
    sub = i_pop && i_pop_first;
    flits_nxt = flits_r;
    if (add && !sub) begin
      flits_nxt = flits_r + flit_cnt_t'(1);
    end else if (sub && !add) begin
      flits_nxt = flits_r - flit_cnt_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_row_r <= '0;
      seq_r    <= '0;
      resv_r   <= '0;
      flits_r  <= '0;
    end else begin
      in_row_r <= in_row_nxt;
      seq_r    <= seq_nxt;
      resv_r   <= resv_nxt;
      flits_r  <= flits_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // P1: SEQ into row 0, ACK and CREDIT cleared (they are added at send time)
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_p1_data
    p1_data_nxt = i_body_data;
    if (in_row_r == '0) begin
      p1_data_nxt[SEQ_LSB+:SEQ_W] = seq_r;
      p1_data_nxt[ACK_LSB+:ACK_W] = '0;
      p1_data_nxt[CREDIT_LSB+:CREDIT_W] = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r <= 1'b0;
      p1_first_r <= 1'b0;
      p1_last_r  <= 1'b0;
      p2_valid_r <= 1'b0;
      p2_last_r  <= 1'b0;
      p3_valid_r <= 1'b0;
      p3_last_r  <= 1'b0;
    end else begin
      p1_valid_r <= take;
      p1_first_r <= (in_row_r == '0);
      p1_last_r  <= (in_row_r == ROW_LAST);
      p2_valid_r <= p1_valid_r;
      p2_last_r  <= p1_last_r;
      p3_valid_r <= p2_valid_r;
      p3_last_r  <= p2_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      p1_data_r <= p1_data_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p1_valid_r) begin
      p2_data_r <= p1_data_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p2_valid_r) begin
      p3_data_r <= p2_data_r;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Body CRC, two stages: aligned with P3
  // ---------------------------------------------------------------------------------------
  gys_crc32_row #(
      .ROW_W(ROW_W)
  ) u_crc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(p1_valid_r),
      .i_first(p1_first_r),
      .i_last (p1_last_r),
      .i_data (p1_data_r),
      .o_valid(crc_valid),
      .o_last (crc_last),
      .o_crc  (crc_val)
  );

  // ---------------------------------------------------------------------------------------
  // Stage FIFO: the body CRC goes into the CRC field of the last row
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_stg_wr
    stg_wr      = p3_valid_r;
    stg_wr_data = p3_data_r;
    if (p3_last_r) begin
      stg_wr_data[CRC_FIELD_LSB+:CRC_W] = crc_val;
    end
  end

  assign stg_flush = 1'b0;

  gys_fifo #(
      .WIDTH(ROW_W),
      .DEPTH(STAGE_ROWS)
  ) u_stage (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (stg_flush),
      .i_wr_valid(stg_wr),
      .o_wr_ready(stg_wr_ready),
      .i_wr_data (stg_wr_data),
      .o_rd_valid(stg_rd_valid),
      .i_rd_ready(i_pop),
      .o_rd_data (o_stage_data),
      .o_level   (stg_level)
  );

  assign o_flit_avail = (flits_r != '0);
  assign o_seq_next   = seq_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The body's last flag matches the row count: bodies are whole flits.
  a_body_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> (i_body_last == (in_row_r == ROW_LAST)))
  else $error("gys_replay_prep: body last flag does not match ROWS_PER_FLIT");

  // AXI source rule on the body input.
  a_body_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_body_valid && !o_body_ready |=> i_body_valid && $stable(
      i_body_data
  ))
  else $error("gys_replay_prep: body valid or data changed before the transfer");

  // The reservation keeps the stage FIFO from overflowing.
  a_stage_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stg_wr |-> stg_wr_ready)
  else $error("gys_replay_prep: stage FIFO written while full");

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> stg_rd_valid)
  else $error("gys_replay_prep: stage popped while empty");

  a_pop_first_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop && i_pop_first |-> o_flit_avail)
  else $error("gys_replay_prep: flit started before its last row was taken");

  a_flits_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flits_r <= flit_cnt_t'(2))
  else $error("gys_replay_prep: more than two flits staged");

  a_crc_align :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (crc_valid == p3_valid_r) && (!p3_valid_r || (crc_last == p3_last_r)))
  else $error("gys_replay_prep: CRC pipeline out of step with the row delay");

  // Reserved rows are in the pipeline or in the stage.
  a_resv_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      resv_r == (stg_level + stage_cnt_t'(p1_valid_r) + stage_cnt_t'(p2_valid_r) +
      stage_cnt_t'(p3_valid_r)))
  else $error("gys_replay_prep: row reservation differs from the rows held");

  a_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) committed <= DEPTH_SEQ)
  else $error("gys_replay_prep: more flits hold a SEQ than REPLAY_DEPTH");
`endif

endmodule
