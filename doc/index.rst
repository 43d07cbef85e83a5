Geyser-C2C
==========

Socket-to-socket link controller: eight data lanes and a spare per direction of 64B/66B at
25.78125 Gbaud, 256-byte flits with CRC-32 and go-back-N replay, eight credited virtual channels
on AXI4-Stream, lane repair, counters, trace and remote debug over a sideband.

.. toctree::
   :maxdepth: 2

   architecture
   spec/flit
   spec/lane
   spec/fec
   spec/cut_through
   spec/low_power
   spec/protocol
   spec/interfaces
   spec/errors
   spec/events
   registers
   spec/targets
   units/common
   units/tx_qos
   units/flit_pack
   units/replay
   units/rx_check
   units/fec
   units/pcs
   units/mlane
   units/train
   units/rx_buf
   units/credit
   units/sb
   units/dbg
   units/regs
   units/top
   integration
   test_plan
