// c2c_lane_if: controls of the lane model for one direction (the far end's transmit lanes to
// this end's receive lanes), set by the test classes.
`timescale 1ps / 1fs
interface c2c_lane_if;
  localparam int unsigned MAX_PHY = gys_pkg::MAX_PHY;

  int unsigned skew_bits[MAX_PHY];  // stream delay per lane, in bits
  int unsigned delay_words;  // channel delay of every lane, in words
  logic [MAX_PHY-1:0] invert;  // the pair is swapped on the board
  logic [MAX_PHY-1:0] dead;  // lane dead: no signal, garbage
  int unsigned ber_ppm[MAX_PHY];  // random bit errors per million bits
  int unsigned flip_req[MAX_PHY];  // one-shot: flip this many bits next word
  int unsigned flip_data_req[MAX_PHY];  // one-shot: flip one payload bit of the next data block
  logic tx_ready;  // the PHY's transmit ready of the far end
  longint unsigned bits_flipped[MAX_PHY];
  // Block-aware faults and observations. The model descrambles each lane's transmit stream as
  // it enters the channel (before the skew), so it sees the block types, the AM fields and,
  // on the lane carrying logical lane 0, the header of every flit.
  logic [MAX_PHY-1:0] am_corrupt;  // every AM entering the lane gets its block type flipped
  longint unsigned am_corrupted[MAX_PHY];
  int corrupt_seq;  // SEQ of the data flit to corrupt (-1: none), in its header block
  int unsigned corrupt_seq_cnt;  // copies of that SEQ still to corrupt (original, replays)
  int unsigned corrupt_nack_cnt;  // NACK flits still to corrupt
  longint unsigned flits_corrupted;
  longint unsigned nacks_corrupted;
  longint unsigned data_flits_seen;  // data flit headers seen on logical lane 0
  longint unsigned flits_seen;  // flit headers of any type seen on logical lane 0
  int unsigned last_flit_type;  // data: slots used (1..15); control: 16 + kind
  // SKIP blocks that leave the channel in the same block time as an AM on another lane that
  // carries a logical lane, per lane, and the lane cycle (channel clock) of the last of them
  // and of the last SKIP.
  longint unsigned skip_at_am[MAX_PHY];
  longint unsigned last_skip_at_am[MAX_PHY];
  longint unsigned last_skip[MAX_PHY];
  longint unsigned last_am[MAX_PHY];  // lane cycle (channel clock) of the last AM leaving
  longint unsigned cycle;
  longint unsigned skip_del_at_am[MAX_PHY];  // of those, deleted by the receiving elastic buffer

  initial begin
    for (int p = 0; p < MAX_PHY; p++) begin
      skew_bits[p] = 0;
      ber_ppm[p] = 0;
      flip_req[p] = 0;
      flip_data_req[p] = 0;
      bits_flipped[p] = 0;
      am_corrupted[p] = 0;
      skip_at_am[p] = 0;
      last_skip_at_am[p] = 0;
      last_skip[p] = 0;
      last_am[p] = 0;
      skip_del_at_am[p] = 0;
    end
    am_corrupt = '0;
    corrupt_seq = -1;
    corrupt_seq_cnt = 0;
    corrupt_nack_cnt = 0;
    flits_corrupted = 0;
    nacks_corrupted = 0;
    data_flits_seen = 0;
    flits_seen = 0;
    last_flit_type = 0;
    cycle = 0;
    delay_words = 0;
    invert = '0;
    dead = '0;
    tx_ready = 1'b0;
  end
endinterface
