Sideband test (tb_sb)
=====================

Test plan of ``dv/unit/sb``: two ``gys_sb``, end A and end B, each on its own core clock (B
300 ppm slower, random phase, resets released a random number of cycles apart), joined by a
channel model per direction. The bench is written from the unit page (line, framing, packet
format, CRC, retry protocol) and the register page (SB block); it uses only the port list of
``gys_sb``. One test per run, chosen by ``+test=``; both configurations.

Structure
---------

=======================  ====================================================================
File                     Content
=======================  ====================================================================
tb_sb.sv                 top: clocks, resets, the two ends, watchdog
sb_if.sv                 ``sb_end_if`` (one end's ports but the pins), ``sb_wire_if`` (one
                         direction's pins at the sender and at the receiver)
sb_tb_pkg.sv             the class files below
sb_pkt.svh               packet fields and a CRC-16 from the unit page, checked at start
                         against the page's worked examples
sb_channel.svh           one direction: delay, data bit errors (a whole bit inverted), stuck
                         data or clock line, clock-line glitches
sb_monitor.svh           deframer and CRC check of the unit page on one wire pair, at the
                         sender's pins and at the receiver's (not armed while that end is in
                         reset)
sb_bus_driver.svh        register-bus master, SB-block port and REMOTE-window port
sb_regfile.svh           stand-in for gys_regs on the remote port: word memory, random ready
                         and answer delays (2 % of answers up to 400 cycles), err at 0x7F00 up
sb_ref_model.svh         access checks and the packet accounting below
sb_env.svh               the ends, event and interrupt counts, traffic, register checks
sb_test.svh              the tests (dispatch by name)
sb_test_event_pulse.svh  ``event_pulse``: one-cycle cause pulses under bit errors
=======================  ====================================================================

Checks
------

* Remote accesses: every access a driver issues is kept with its answer. The far end's
  register-file log must be the issued sequence in order, with only failed accesses missing
  (none lost, none done twice); an access answered without a local failure carries the far
  end's data and err. On a clean channel every access succeeds except those to offsets the
  register file answers with err, which must answer err.
* Packet accounting, per direction: frames at the sender's pins are matched in order with the
  CRC-good frames at the receiver's pins. A sequenced packet one past the last new number is
  new, any other a resend (SYNC restarts the numbering). Lost = never received intact;
  duplicate = received intact again. Every resend repairs a loss or makes a duplicate, so the
  prediction is: retries = lost sequenced packets + duplicates. Checked exactly against the
  sender's ``sb_retry`` events and ``SB_RETRIES``, with the receiver's CRC errors
  (``sb_crc_err``, ``SB_CRC_ERRS``) equal to the monitor's bad frames, its good packets and
  duplicates equal to the monitor's, and the sender's packet count equal to the frames on the
  wire. Keepalives are stopped (a long timer) before counting so that nothing is in flight.

Tests
-----

============  ==================================================================================
test          what it does and checks
============  ==================================================================================
rmt           150 random reads and writes each way at once (5 % to err offsets), random byte
              enables; access checks, packet accounting, no retry or CRC error
biterr        the same with data bit errors both ways (400 per million bits); retries predicted
              exactly from the errors, at least one retry
inj           60 accesses from A with six ``i_inj_crc`` pulses; six injections applied, six CRC
              errors at B, retries predicted; MEASURED the slowest access
stuck         A's data line stuck (0 or 1) under a remote read: err answer, both ends go down
              (one ``down`` interrupt each, ``SB_STICKY.DOWN``, ``SB_STATUS.UP`` low, a
              remote-access interrupt), a read while down fails at once; line released: both up
              again, MEASURED recovery time, W1C of the sticky, 30 accesses each way succeed
param         parameters of both ends exchanged at start (far set, strobe, ``SB_STATUS``,
              ``SB_FAR_PARAM``, ``SB_FAR_INTERVALS``, no mismatch); B's AM interval changed:
              sent again, mismatch and one interrupt on both ends; back to equal: mismatch clears
repair        eight repair reports each way at once, random lanes: delivered in order on the far
              end's ``o_far_fail_*``, ``SB_REPAIR_CNT`` both halves, REPAIR_ACK seen on the wire
events        twelve changes of each end's raw causes: far value and ``SB_FAR_IRQ_*`` equal, one
              ``far_err`` / ``far_link`` / ``far_dbg`` pulse per change that raised such a bit
glitch        clock-line glitches both ways under traffic (3,000 per million bits): access checks
              (nothing lost or done twice, order kept); counts printed, not predicted (a glitch
              shorter than a core cycle may be missed by the receiver and seen by the monitor)
reset         B reset under A's traffic: both ends resynchronize (MEASURED), then 30 accesses each
              way succeed; B runs at the reset H = 8, A at H = 4
enable        ``SB_CTRL.ENABLE`` cleared on A: A not up, a window access fails at once, B goes
              down (one interrupt), A does not; enabled again: both up, 20 accesses each way
              succeed
event_once    no interrupt cause changes: 20,000 core cycles after both ends are up, the frames
              each end sent hold exactly one EVENT (the one of the protocol start), resends of it
              aside
event_pulse   A's causes pulsed for one core cycle, H = 4, data bit errors both ways (2,000 per
              million bits): 24 single pulses of random causes 200 to 3,000 cycles apart (several
              rise while one EVENT is on its way; a cause pulses again only after B has shown it
              back at zero), then six pairs where the second pulse follows the end of the first
              EVENT carrying the cause at A's pins (before its acknowledge can return). From the
              bench's record of the pulses and the frames on the wires: every pulse carried by an
              EVENT whose first sending starts after the pulse and that B receives intact; B's far
              value rises once per single pulse and once per pair, per cause, and ends at zero;
              B's far interrupts equal the rises of its far value per group; a retry happened
tput          100 reads one way, then 100 each way at once, H = 4: MEASURED latency and rate
tput8         the same at the reset value H = 8
============  ==================================================================================

Not covered
-----------

Sideband through the top level with gys_regs (the top-level bench), a retry limit of zero, a
far-end request queue overflow, register writes with partial byte enables to the SB block (the
window writes use random byte enables), and coverage collection.
