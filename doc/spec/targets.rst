Targets
=======

The figures of the requirements, at SOCKET, and how each is measured. A figure is reported with
the make target and the test that measured it (README, measured results).

==========================================================  =================================
Target                                                      Measured by
==========================================================  =================================
Both directions, all VCs, 80-byte messages, no errors: at   top-level throughput test
least 0.68 messages per lane-clock cycle each way (a full   (``make test``, dv/top)
flit every four cycles gives 0.75)
One message on an idle link over a zero-delay channel: at   top-level latency test
most 60 core cycles from fabric in to far fabric out        (``make test``, dv/top)
One corrupted flit at full load with a 100-lane-cycle       top-level crc_loss test, the
round trip: throughput loss of at most the round trip plus  whole block with the lane paths
40 lane cycles                                              (``make test``, dv/top); the link
                                                            layer alone: link-layer bench
                                                            (dv/unit/link)
One VC alone with a 160-lane-cycle round trip: at least     top-level test (``make test``);
0.68 messages per lane cycle, with 64-byte messages;        80-byte messages reported against
80-byte messages are bounded by the port at 0.64            the port bound of 0.64
A lane dying under load: traffic resumes on the spare       lane-path bench and top-level
within 8192 lane cycles, with nothing lost or duplicated    test (``make test``)
Reference flow: ASAP7, core 500 MHz, lanes 390.625 MHz,     ``make synth`` (before placement)
APB 100 MHz
==========================================================  =================================

Unit rates that these need: every core-side stage at least 2.93 slots per core cycle; the packer
at least two messages per core cycle from different VCs; the receive buffer one slot entry per
core cycle in and at least 1.06 beats per core cycle out in aggregate; link overhead (AM, SKIP,
standalone control flits) under 9 %.
