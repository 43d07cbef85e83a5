// gys_train_pkg: link states and fixed timers shared by the modules of the gys_train state
// machine (gys_train_fsm, gys_train_tmr, gys_train_fail).
//
// Function: the link state encoding (the o_state value of gys_train) and the fixed timer
//           lengths in lane cycles (the unit page, train, derives the retrain time from them).
// Latency:  none.
// Handshakes: none.
package gys_train_pkg;

  localparam int unsigned LINK_RST_CYCLES = 16;  // shortest link reset
  localparam int unsigned HOLD_CYCLES = 128;  // TS ignored at each attempt start
  localparam int unsigned DRAIN_CYCLES = 64;  // data mode kept after a cause: flit ends
  // TS2 mode cycles before data mode. Ordering hazard: the far end enables its deskew only
  // after 16 identical TS2 on its latest lane plus about 5 cycles of pipeline, and its deskew
  // misses an AM that arrives before the enable; the first AM follows data mode entry at once.
  // So this phase covers 16 TS2, the largest lane skew (DESKEW_DEPTH - 1 = 15 blocks plus the
  // elastic-buffer phases) and that pipeline, with margin.
  localparam int unsigned TS2_TX_CYCLES = 64;
  localparam int unsigned TS2_WAIT_MIN = 256;  // shortest wait for the far end's TS2

  // Link state; the encoding is the o_state value.
  typedef enum logic [3:0] {
    S_RESET    = 4'd0,  // link reset, lanes send LIDLE
    S_HOLD     = 4'd1,  // attempt start: TS1 sent, received TS ignored
    S_LOCK     = 4'd2,  // TS1, waiting for the first ready lane
    S_JOIN     = 4'd3,  // TS1, join hold running
    S_SETTLE   = 4'd4,  // width and transmit map computed
    S_TS2      = 4'd5,  // TS2 sent, receive numbering awaited
    S_TS2_DONE = 4'd6,  // receive map set, TS2 until enough are sent
    S_ALIGN    = 4'd7,  // data mode, waiting for alignment
    S_UP       = 4'd8,  // lanes up
    S_DRAIN    = 4'd9   // retrain cause seen, data mode kept while the flit ends
  } train_state_e;

endpackage
