// c2c_apb_xfer: one APB4 transfer as driven and as seen on the bus: the request, and the
// response with the number of wait states (access cycles with PREADY low).
class c2c_apb_xfer;
  bit                 write;
  logic        [15:0] addr;
  logic        [31:0] wdata;
  logic        [ 3:0] strb;
  logic        [ 2:0] prot;
  logic        [31:0] rdata;
  logic               slverr;
  int unsigned        waits;
  realtime            t_end;

  function string sprint();
    if (write)
      return $sformatf(
          "write 0x%04h data 0x%08h strb %b prot %0d: %s, %0d waits",
          addr,
          wdata,
          strb,
          prot,
          slverr ? "PSLVERR" : "OKAY",
          waits
      );
    return $sformatf(
        "read 0x%04h prot %0d: data 0x%08h %s, %0d waits",
        addr,
        prot,
        rdata,
        slverr ? "PSLVERR" : "OKAY",
        waits
    );
  endfunction
endclass
