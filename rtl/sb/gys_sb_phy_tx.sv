// gys_sb_phy_tx: sideband transmitter: forwarded clock, framing, bit stuffing and CRC-16.
//
// Function:   o_sb_clk is a core clock divided by 2*H (H = i_half, values below 4 act as 4),
//             from a flop. Each falling edge of o_sb_clk starts a bit: o_sb_data changes
//             there, half a sideband period before the rising edge the receiver samples. At
//             every bit start in idle, o_pull offers the slot: a packet given in that cycle
//             (i_pkt_valid, its 48 body bits) is sent as the flag 0x7E, then the 64 packet bits
//             most significant first, with a 0 inserted after every five 1s of the packet (the
//             last bits included). The CRC-16 is computed bit-serially and sent after the body;
//             i_pkt_inj inverts its last bit. The line idles at 1; a packet starts either right
//             after the previous one or after at least 7 idle 1s: a shorter run would join the
//             1s at the end of the previous packet into a false flag. While i_enable is low the
//             clock stays low, the data high, and a packet in progress is abandoned.
// Latency:    a packet takes 8 + 64 + (stuffed bits) sideband periods of 2*H core cycles;
//             o_done pulses the cycle after its last bit starts on the line.
// Handshakes: o_pull is a one-cycle offer; i_pkt_valid is read only in that cycle.
module gys_sb_phy_tx (
    // Clock and reset (core)
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // Control
    input  logic                          i_enable,
    input  logic [                   7:0] i_half,
    // Packet source
    output logic                          o_pull,
    input  logic                          i_pkt_valid,
    input  logic [gys_sb_pkg::BODY_W-1:0] i_pkt_body,
    input  logic                          i_pkt_inj,
    output logic                          o_done,
    // Sideband pins
    output logic                          o_sb_clk,
    output logic                          o_sb_data
);
  import gys_sb_pkg::*;

  localparam logic [7:0] HALF_MIN = 8'd4;
  localparam int unsigned IDX_W = 7;  // bit index 0..64 (64: the final stuffed bit)
  localparam logic [IDX_W-1:0] IDX_BODY_END = IDX_W'(BODY_W);
  localparam logic [IDX_W-1:0] IDX_LAST = IDX_W'(PKT_W - 1);
  localparam logic [IDX_W-1:0] IDX_FLAG_LAST = IDX_W'(7);
  localparam logic [2:0] RUN_MAX = 3'(STUFF_RUN);
  localparam logic [2:0] IDLE_MIN = 3'd7;

  typedef enum logic [1:0] {
    S_IDLE,
    S_FLAG,
    S_DATA,
    S_TAIL   // the stuffed 0 after the last packet bit
  } state_e;

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  logic   [       7:0] half;
  logic   [       7:0] div_r;
  logic   [       7:0] div_nxt;
  logic                edge_tick;  // o_sb_clk toggles this cycle
  logic                bit_tick;  // a falling edge: a new bit goes on the line
  logic                clk_r;
  logic                clk_nxt;
  logic                data_r;
  logic                data_nxt;
  state_e              state_r;
  state_e              state_nxt;
  logic   [ IDX_W-1:0] idx_r;
  logic   [ IDX_W-1:0] idx_nxt;
  logic   [       2:0] ones_r;
  logic   [       2:0] ones_nxt;
  logic   [BODY_W-1:0] sh_r;
  logic   [BODY_W-1:0] sh_nxt;
  logic                sh_en;
  logic   [ CRC_W-1:0] crc_r;
  logic   [ CRC_W-1:0] crc_nxt;
  logic                inj_r;
  logic                inj_nxt;
  logic                take;
  logic                dbit;
  logic                done_nxt;
  logic                done_r;
  logic   [       2:0] idle_r;  // idle 1s sent since the last packet (saturates at 7)
  logic   [       2:0] idle_nxt;

  // ---------------------------------------------------------------------------------------
  // Clock divider: a toggle every H core cycles; a falling edge starts a bit
  // ---------------------------------------------------------------------------------------
  assign half = (i_half < HALF_MIN) ? HALF_MIN : i_half;
  assign edge_tick = i_enable && (div_r >= half - 8'd1);
  assign bit_tick = edge_tick && clk_r;

  always_comb begin : c_div
    div_nxt = edge_tick ? 8'd0 : div_r + 8'd1;
    clk_nxt = edge_tick ? !clk_r : clk_r;
    if (!i_enable) begin
      div_nxt = 8'd0;
      clk_nxt = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Bit sequencer: idle ones, flag, stuffed packet bits
  // ---------------------------------------------------------------------------------------
  assign o_pull = bit_tick && (state_r == S_IDLE) && ((idle_r == 3'd0) || (idle_r == IDLE_MIN));
  assign take = o_pull && i_pkt_valid;
  // Body bits leave from the top of the shift register; then the CRC register shifts out.
  assign dbit = (idx_r < IDX_BODY_END) ? sh_r[BODY_W-1] :
      (crc_r[CRC_W-1] ^ (inj_r && (idx_r == IDX_LAST)));

  always_comb begin : c_seq
    state_nxt = state_r;
    idx_nxt = idx_r;
    ones_nxt = ones_r;
    data_nxt = data_r;
    crc_nxt = crc_r;
    inj_nxt = inj_r;
    sh_en = 1'b0;
    sh_nxt = {sh_r[BODY_W-2:0], 1'b0};
    done_nxt = 1'b0;
    idle_nxt = idle_r;
    if (bit_tick) begin
      unique case (state_r)
        S_IDLE: begin
          data_nxt = 1'b1;
          if (idle_r != IDLE_MIN) idle_nxt = idle_r + 3'd1;
          if (take) begin
            data_nxt = FLAG[7];
            state_nxt = S_FLAG;
            idx_nxt = IDX_W'(1);
            sh_en = 1'b1;
            sh_nxt = i_pkt_body;
            crc_nxt = CRC_PRESET;
            inj_nxt = i_pkt_inj;
          end
        end
        S_FLAG: begin
          data_nxt = FLAG[3'(7-idx_r)];
          idx_nxt  = idx_r + IDX_W'(1);
          if (idx_r == IDX_FLAG_LAST) begin
            state_nxt = S_DATA;
            idx_nxt   = '0;
            ones_nxt  = '0;
          end
        end
        S_DATA: begin
          if (ones_r == RUN_MAX) begin
            data_nxt = 1'b0;
            ones_nxt = '0;
          end else begin
            data_nxt = dbit;
            ones_nxt = dbit ? ones_r + 3'd1 : 3'd0;
            idx_nxt  = idx_r + IDX_W'(1);
            if (idx_r < IDX_BODY_END) begin
              sh_en   = 1'b1;
              crc_nxt = crc_step(crc_r, dbit);
            end else begin
              crc_nxt = {crc_r[CRC_W-2:0], 1'b0};
            end
            if (idx_r == IDX_LAST) begin
              done_nxt  = 1'b1;
              idle_nxt  = 3'd0;
              state_nxt = (dbit && (ones_r == RUN_MAX - 3'd1)) ? S_TAIL : S_IDLE;
            end
          end
        end
        S_TAIL: begin
          data_nxt  = 1'b0;
          ones_nxt  = '0;
          state_nxt = S_IDLE;
        end
        default: state_nxt = S_IDLE;
      endcase
    end
    if (!i_enable) begin
      state_nxt = S_IDLE;
      data_nxt  = 1'b1;
      idle_nxt  = IDLE_MIN;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      div_r   <= '0;
      clk_r   <= 1'b0;
      data_r  <= 1'b1;
      state_r <= S_IDLE;
      idx_r   <= '0;
      ones_r  <= '0;
      crc_r   <= CRC_PRESET;
      inj_r   <= 1'b0;
      done_r  <= 1'b0;
      idle_r  <= IDLE_MIN;
    end else begin
      div_r   <= div_nxt;
      clk_r   <= clk_nxt;
      data_r  <= data_nxt;
      state_r <= state_nxt;
      idx_r   <= idx_nxt;
      ones_r  <= ones_nxt;
      crc_r   <= crc_nxt;
      inj_r   <= inj_nxt;
      done_r  <= done_nxt;
      idle_r  <= idle_nxt;
    end
  end

  // Datapath: the body shift register (enabled), not reset.
  always_ff @(posedge i_clk) begin
    if (sh_en) begin
      sh_r <= sh_nxt;
    end
  end

  assign o_sb_clk  = clk_r;
  assign o_sb_data = data_r;
  assign o_done    = done_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_bit_on_fall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_sb_data != $past(
      o_sb_data
  )) && i_enable && $past(
      i_enable
  ) |-> $fell(
      o_sb_clk
  ))
  else $error("gys_sb_phy_tx: data changed away from a falling clock edge");

  a_no_six_ones :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == S_DATA) |-> (ones_r <= RUN_MAX))
  else $error("gys_sb_phy_tx: run of ones longer than the stuffing allows");
`endif

endmodule
