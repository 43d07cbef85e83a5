// gys_bus_sync: request/acknowledge crossing of a data word (two-phase toggle handshake).
//
// Function:   a source transfer (i_src_valid && o_src_ready) loads i_src_data into a source
//             register and flips a request toggle. The toggle crosses through gys_sync; on its
//             change the destination loads the source register, stable since the transfer, and
//             shows o_dst_valid for one cycle. o_dst_data holds until the next transfer and is
//             RESET_VAL from the destination reset to the first transfer after it, so no value
//             of before a destination reset is read after it. The destination's toggle crosses
//             back as the acknowledge; o_src_ready returns when it arrives. A source offering
//             every cycle gets a fresh value across every round trip (snapshot use).
// Latency:    o_dst_valid STAGES+1 destination cycles after the transfer; o_src_ready low for
//             STAGES+1 destination plus STAGES source cycles, each plus sampling uncertainty.
// Handshakes: source valid/ready; o_src_ready is low from the cycle after i_src_rst_n is sampled
//             low to the first cycle after its release. Destination: o_dst_valid is a one-cycle
//             strobe, no back-pressure. With both resets from one reset through synchronizers, a
//             transfer made before the destination leaves reset is delivered when it does, and
//             while a reset is entered one extra strobe of the last word may come first.
// Timing:     the source register to destination register path is a crossing with data held
//             stable for at least STAGES destination cycles: constrain it with a maximum delay
//             of one destination period instead of a false path.
module gys_bus_sync #(
    parameter int unsigned             WIDTH     = 8,
    parameter int unsigned             STAGES    = 2,
    parameter logic        [WIDTH-1:0] RESET_VAL = '0
) (
    // Source side, i_src_clk domain
    input  logic             i_src_clk,
    input  logic             i_src_rst_n,
    input  logic             i_src_valid,
    output logic             o_src_ready,
    input  logic [WIDTH-1:0] i_src_data,
    // Destination side, i_dst_clk domain
    input  logic             i_dst_clk,
    input  logic             i_dst_rst_n,
    output logic             o_dst_valid,
    output logic [WIDTH-1:0] o_dst_data
);

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!(STAGES >= 2)) begin : g_bad_param
    $error("gys_bus_sync: STAGES must be at least 2");
  end
  if (!(WIDTH >= 1)) begin : g_bad_width
    $error("gys_bus_sync: WIDTH must be at least 1");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  logic             src_run_r;  // source side out of reset
  logic             src_req_r;  // request toggle
  logic             src_req_nxt;
  logic [WIDTH-1:0] src_data_r;  // held while the request is in flight
  logic             src_ack;  // destination toggle, synchronized to i_src_clk
  logic             src_xfer;

  logic             dst_req;  // request toggle, synchronized to i_dst_clk
  logic             dst_ack_r;  // destination copy of the toggle, returned as the acknowledge
  logic             dst_ack_nxt;
  logic             dst_new;  // request toggle changed: source register is stable
  logic             dst_valid_r;
  logic             dst_valid_nxt;
  logic [WIDTH-1:0] dst_data_r;

  // ---------------------------------------------------------------------------------------
  // Source side
  // ---------------------------------------------------------------------------------------
  assign o_src_ready = src_run_r && (src_req_r == src_ack);
  assign src_xfer    = i_src_valid && o_src_ready;

  always_comb begin : c_src_req
    src_req_nxt = src_req_r ^ src_xfer;
  end

  always_ff @(posedge i_src_clk) begin
    if (!i_src_rst_n) begin
      src_run_r <= 1'b0;
      src_req_r <= 1'b0;
    end else begin
      src_run_r <= 1'b1;
      src_req_r <= src_req_nxt;
    end
  end

  // Datapath register, loaded only on a transfer.
  always_ff @(posedge i_src_clk) begin
    if (src_xfer) begin
      src_data_r <= i_src_data;
    end
  end

  gys_sync #(
      .WIDTH    (1),
      .STAGES   (STAGES),
      .RESET_VAL(1'b0)
  ) u_ack_sync (
      .i_clk  (i_src_clk),
      .i_rst_n(i_src_rst_n),
      .i_d    (dst_ack_r),
      .o_q    (src_ack)
  );

  // ---------------------------------------------------------------------------------------
  // Destination side
  // ---------------------------------------------------------------------------------------
  gys_sync #(
      .WIDTH    (1),
      .STAGES   (STAGES),
      .RESET_VAL(1'b0)
  ) u_req_sync (
      .i_clk  (i_dst_clk),
      .i_rst_n(i_dst_rst_n),
      .i_d    (src_req_r),
      .o_q    (dst_req)
  );

  assign dst_new = dst_req ^ dst_ack_r;

  always_comb begin : c_dst_ctrl
    dst_ack_nxt   = dst_req;
    dst_valid_nxt = dst_new;
  end

  always_ff @(posedge i_dst_clk) begin
    if (!i_dst_rst_n) begin
      dst_ack_r   <= 1'b0;
      dst_valid_r <= 1'b0;
    end else begin
      dst_ack_r   <= dst_ack_nxt;
      dst_valid_r <= dst_valid_nxt;
    end
  end

  // Destination register: samples the source register only after the request toggle has
  // passed the synchronizer, so the source register has been stable for STAGES destination
  // cycles. It is reset: a snapshot user reads it in every cycle, and a destination reset
  // (the link reset of the lane domain) may end before the source's reset has and before a
  // transfer has crossed, so without the reset the value of before it would be read.
  always_ff @(posedge i_dst_clk) begin
    if (!i_dst_rst_n) begin
      dst_data_r <= RESET_VAL;
    end else if (dst_new) begin
      dst_data_r <= src_data_r;
    end
  end

  assign o_dst_valid = dst_valid_r;
  assign o_dst_data  = dst_data_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The source register does not change while a request is in flight.
  a_src_stable :
  assert property (@(posedge i_src_clk) disable iff (!i_src_rst_n) !o_src_ready |=> $stable(
      src_data_r
  ))
  else $error("gys_bus_sync: source register changed while in flight");

  // One strobe per transfer: the next toggle needs a full round trip.
  a_dst_single :
  assert property (@(posedge i_dst_clk) disable iff (!i_dst_rst_n) o_dst_valid |=> !o_dst_valid)
  else $error("gys_bus_sync: destination valid longer than one cycle");

  // The destination data holds between strobes and is the reset value after a destination
  // reset until the first strobe.
  a_dst_hold :
  assert property (@(posedge i_dst_clk) disable iff (!i_dst_rst_n) !dst_new |=> $stable(o_dst_data))
  else $error("gys_bus_sync: destination data changed without a transfer");
`endif

endmodule
