// sb_channel: one direction of the sideband wires: transport delay, bit errors on data, stuck
// lines and glitches on the clock line.
//
// A data bit error inverts one whole bit (from one falling edge of the forwarded clock to the
// next), so the receiver and the monitor at its pins see the same wrong bit. A glitch inverts
// the clock line for glitch_ps picoseconds at a random point of a half period.
class sb_channel;
  virtual sb_wire_if vif;
  string             name;
  int unsigned       delay_ps   = 3000;
  int unsigned       p_bit_err  = 0;  // per million bits
  bit                stuck_data = 1'b0;
  bit                stuck_val  = 1'b1;
  bit                stuck_clk  = 1'b0;
  int unsigned       p_glitch   = 0;  // per million bits
  int unsigned       glitch_ps  = 1500;
  int unsigned       bits       = 0;
  int unsigned       bit_errs   = 0;
  int unsigned       glitches   = 0;
  bit                clk_now    = 1'b0;
  bit                data_now   = 1'b1;
  bit                glitch_on  = 1'b0;

  function new(virtual sb_wire_if vif_i, string name_i);
    vif  = vif_i;
    name = name_i;
  endfunction

  function void drive();
    vif.rx_clk  = stuck_clk ? 1'b0 : (clk_now ^ glitch_on);
    vif.rx_data = stuck_data ? stuck_val : data_now;
  endfunction

  task automatic run();
    vif.rx_clk  = 1'b0;
    vif.rx_data = 1'b1;
    fork
      clk_path();
      data_path();
    join_none
  endtask

  task automatic clk_path();
    forever begin
      bit v;
      @(vif.tx_clk);
      v = vif.tx_clk;
      fork
        begin
          bit vv;
          bit fall;
          vv   = v;
          fall = !v;
          #(delay_ps * 1ps);
          clk_now = vv;
          drive();
          if (fall && p_glitch != 0 && $urandom_range(999_999) < p_glitch) begin
            glitches++;
            #(($urandom_range(2000) + 500) * 1ps);
            glitch_on = 1'b1;
            drive();
            #(glitch_ps * 1ps);
            glitch_on = 1'b0;
            drive();
          end
        end
      join_none
    end
  endtask

  task automatic data_path();
    forever begin
      bit d;
      bit flip;
      @(vif.tx_data or negedge vif.tx_clk);
      #1ps;
      d = vif.tx_data;
      flip = 1'b0;
      if (!vif.tx_clk) begin
        bits++;
        if (p_bit_err != 0 && $urandom_range(999_999) < p_bit_err) begin
          flip = 1'b1;
          bit_errs++;
        end
      end
      fork
        begin
          bit dd;
          dd = d ^ flip;
          #((delay_ps - 1) * 1ps);
          data_now = dd;
          drive();
        end
      join_none
    end
  endtask
endclass
