// fec_flit_gen: framer-form flits as gys_replay gives them in FEC mode (Forward error
// correction, "Placement and mode"; Flit format): data flits of TYPE 1 to 14 with the slot codes
// and slots of the used slots random and the rest zero, control flits, and the null idle flit;
// bytes 236 to 251 (slot 14) zero and the CRC-32 of bytes 0 to 251.
class fec_flit_gen;

  localparam int unsigned SLOT_BYTES = 16;
  localparam int unsigned HDR_BYTES = 12;
  localparam int unsigned FEC_SLOTS = 14;

  int unsigned p_null = 150;  // per mille of null idle flits
  int unsigned p_ctrl = 100;  // per mille of control flits

  function flit_t data_flit();
    flit_t       f;
    int unsigned typ;
    f = '0;
    typ = fec_log::range(1, FEC_SLOTS);
    f[3:0] = 4'(typ);
    f[4] = fec_log::chance(100);
    f[14:5] = 10'(fec_log::next());
    f[24:15] = 10'(fec_log::next());
    f[35:25] = 11'(fec_log::next());
    for (int unsigned k = 0; k < typ; k++) begin
      f[36+4*k+:4] = 4'(fec_log::next());
      for (int unsigned b = 0; b < SLOT_BYTES; b++)
      f = set_byte(f, HDR_BYTES + SLOT_BYTES * k + b, 8'(fec_log::next()));
    end
    return set_crc(f);
  endfunction

  function flit_t ctrl_flit();
    flit_t f;
    f = '0;
    f[7:4] = 4'(fec_log::range(1, 5));
    f[24:15] = 10'(fec_log::next());
    for (int unsigned v = 0; v < 8; v++) f[96+16*v+:11] = 11'(fec_log::next());
    return set_crc(f);
  endfunction

  function flit_t next_flit();
    if (fec_log::chance(p_null)) return null_framer();
    if (fec_log::chance(p_ctrl)) return ctrl_flit();
    return data_flit();
  endfunction

endclass
