Errors
======

Every error is counted; the counters are selected into the debug unit's event counters by their
event number.

==============================================  ===========================================
Event                                           Action
==============================================  ===========================================
ingress framing error                           drop the message, count per VC, sticky flag
sync-header error / lock loss                   count per lane; lock loss marks the lane
                                                failing (repair)
elastic buffer overflow or underflow            count, restart that buffer; the link layer
                                                recovers the flits
BIP error                                       count per lane; over ``bip_thresh`` in an AM
                                                interval marks the lane failing
alignment lost (AMs out of step, deskew          count, realign; the watchdog restarts lanes
overflow, no block or no AM for the lane
format page's bounds)
CRC error, sequence gap                         count, error episode, one NACK
duplicate flit                                  count, discard
replay timer expiry                             count, go-back-N
replay count reached                            retrain; three retrains in a row without
                                                success take the link down (error interrupt)
credit overrun, bad slot code, bad control      count, error interrupt, drop the affected
flit                                            data
message longer than five slots at the receiver  end it with poison, count
sideband CRC error / retry limit                count, resend / sticky sideband-down flag
trace write SLVERR or DECERR                    log address and response, count, stop the
                                                drain, interrupt
PHY transmit ready drop after link up           link reset, sticky flag, link interrupt
==============================================  ===========================================
