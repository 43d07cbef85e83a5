// c2c_axi_burst: one write burst seen by the trace-memory slave: its address phase, its data
// beats and the response the slave gave.
class c2c_axi_burst;
  logic    [ 47:0] addr;
  logic    [  7:0] len;
  logic    [  3:0] id;
  logic    [  1:0] resp;
  logic    [127:0] data [$];
  logic    [ 15:0] strb [$];
  realtime         t_aw;
  realtime         t_b;

  function string sprint();
    return $sformatf("burst 0x%012h len %0d id %0d resp %0d, %0d beats", addr, len + 1, id, resp,
                     data.size());
  endfunction
endclass
