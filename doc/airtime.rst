Air-time unit
=============

``clm_airtime`` computes PPDU times, Duration values and the longest PSDU that
fits a time budget for the response generator, channel access and the
transmit aggregator. Each client has its own request and result port. One
request is taken per cycle, with the response generator first, then channel
access, then the aggregator. Every result comes back exactly 17 cycles after
its request was taken, so each client sees its results in request order, well
inside the 40-cycle budget. The ports accept nothing while ``rst_n`` is low
and in the first cycle after it rises. A reset drops every request in flight.

Ports
-----

====================  =====  ============  ==============================================
port                  dir    type          meaning
====================  =====  ============  ==============================================
``clk``               in     1             320 MHz clock
``rst_n``             in     1             active-low asynchronous reset
``rsp_at_req_valid``  in     1             request from the response generator
``rsp_at_req``        in     ``at_req_t``  the request
``at_rsp_req_ready``  out    1             the request is taken
``at_rsp_rsp_valid``  out    1             one-cycle result strobe
``at_rsp_rsp``        out    ``at_rsp_t``  the result, with the request's tag
``at_rsp_rsp_error``  out    1             the rate is not in the tables of this build
``ca_at_*``           \-     \-            the same for channel access
``agg_at_*``          \-     \-            the same for the transmit aggregator
====================  =====  ============  ==============================================

The channel access and aggregator ports are named like the response
generator's, with ``ca`` and ``agg`` in place of ``rsp``. ``at_ca_req_ready``
is low while the response generator requests, and ``at_agg_req_ready`` while
either of the others does. A result has no ready and must be taken when it
arrives.

Operations
----------

All times are in 320 MHz cycles. The PPDU time is the preamble plus N_SYM
data symbols, with N_SYM = ceil((16 + 8 x PSDU + 6 x N_ES) / N_DBPS). LDPC
drops the tail term, as in the worked examples of the reference slides
"Wireless LAN frame structure" (slides 18 to 21). The non-HT preamble is
6,400 cycles. The VHT preamble is 11,520 cycles plus 1,280 for each VHT-LTF,
with 1, 2, 4, 4, 6, 6, 8 and 8 LTFs for 1 to 8 streams. A symbol is 1,280
cycles, or 1,152 for VHT with short GI.

=================  ===================================================================
operation          result fields
=================  ===================================================================
``AT_OP_TIME``     ``nsym``, ``ppdu_cycles`` and ``psdu_padded`` for ``length``
``AT_OP_FIT``      ``fit_length``, the longest PSDU whose PPDU fits ``cycles``, or 0
``AT_OP_DUR_ADD``  as TIME, and ``duration_us`` = ceil((cycles + PPDU time) / 320)
``AT_OP_DUR_SUB``  as TIME, and ``duration_us`` = ceil(max(0, cycles - PPDU time) / 320)
=================  ===================================================================

Fields that an operation does not produce are zero. ``psdu_padded`` is the
PSDU length that fills N_SYM symbols, floor((N_SYM x N_DBPS - 16 - 6 x N_ES) /
8), for VHT and the request's length for non-HT. ``fit_length`` is limited to
4,095 octets for non-HT and to the specification's PSDU limit of 4,692,480
octets for VHT.

Rates
-----

N_DBPS and N_ES come from a constant table built at elaboration for 20, 40,
80 and 160 MHz (80+80 uses the 160 MHz entry), 1 to 4 streams and VHT-MCS 0
to 9, and from the eight non-HT rates. N_ES is one BCC encoder per 600 Mb/s at
short GI, raised until both N_DBPS and N_CBPS divide evenly among the
encoders, which gives 6 for 160 MHz, 4 streams, MCS 7. A request is flagged
on ``at_<client>_rsp_error`` and answered with zero fields when its format is
neither non-HT nor VHT, its non-HT rate index is above 7, its VHT-MCS is above
9, its streams or width are beyond the build (2 streams and 80 MHz in the
small build, 4 streams in the large one), or the standard leaves the
combination out (20 MHz MCS 9 with 1, 2 or 4 streams, 80 MHz MCS 6 with 3
streams, 160 MHz MCS 9 with 3 streams).

Limits
------

The results saturate rather than wrap. ``nsym`` stops at 65,535,
``ppdu_cycles`` at 2^24 - 1, ``psdu_padded`` at 2^23 - 1 and ``duration_us``
at 32,767, the largest Duration the field can carry. A Duration is computed
from the saturated PPDU time. Requests inside the specification's PSDU and
PPDU limits never saturate.

Measured results
----------------

The unit test (``make test-one T=clm_airtime``) checks both builds against
the reference model with 20,000 random requests each, drawn over every rate,
width, stream count, guard interval and coding, and against figures typed
from the reference slides. The small build answers examples 1 and 2 with the
error flag, because it has no third stream.

=======================================================  ========================================
check                                                    result
=======================================================  ========================================
slide 17 control frame times, 40 entries                 all exact
worked examples 1 to 4 (523.6, 576, 458 and 1,073.6 us)  all exact, with 131, 131, 115 and 286 symbols
design PSDU of 76,160 octets for example 1               131 symbols, 523.6 us
random requests, large and small build                   20,000 each, no mismatch
worst-case latency, request taken to result              17 cycles
=======================================================  ========================================
