Verification plan
=================

The block is verified against one transaction-level reference model in Python
(``dv/model``), written from the interface specification without reading the
RTL. Expected values come from that model or from an independent
implementation (zlib for CRC-32, scapy for frames, tshark for dissection,
cryptography for CCMP and GCMP), never from the design. Where the model and
the design disagree, the specification decides which one is fixed.

Running the tests
-----------------

``make test`` builds and runs every test in parallel and prints one line per
test and a final ``N passed, N failed`` line. Tests named in
``dv/known_failures.txt`` are counted apart and do not fail the run. Each is
also listed in the README's known issues with its reason. ``make test-one
T=<name>`` runs one test, where the name is a unit bench (for example
``clm_crc32_64``), a model self-test (``py_airtime``) or a top-level test
(``top_large_<test>`` after ``top_build_large``).

Every SystemVerilog test runs under Verilator with assertions on, from random
initial state (``--x-initial unique`` and ``+verilator+rand+reset+2``), on a
fixed seed, with a cycle watchdog, and ends with one ``PASS`` or ``FAIL`` line.

Levels
------

=====================  ======================================================
level                  what it covers
=====================  ======================================================
library                each FIFO, skid buffer, arbiter, CRC, SECDED, reset
                       synchronizer and RAM wrapper against its own model
unit                   each unit with models of its neighbours, directed and
                       random, with backpressure, errors and reset in traffic
model self-tests       the reference model against the reference slides'
                       figures and against scapy and tshark
top level              both builds through the PHY model and the host-memory
                       model, checked against the reference model
Murphi                 the block-ack exchange and the reorder pipeline
                       (``make model``, outside CI)
=====================  ======================================================

Assertions sit in checker modules in ``dv/chk`` that are bound to the design
in simulation. They cover every valid and ready handshake, FIFO bounds, the
invariants of each unit, the transmit-underrun rule, the rule that no
TXOP-starting frame and no CTS starts while NAV or CCA is busy, and the rule
that RREADY is high whenever RVALID is.

Targets
-------

================================================  ====================================  ======================
target                                            figure                                measured by
================================================  ====================================  ======================
air-time result latency                           40 cycles                             ``clm_airtime`` test
block-ack TXSTART after 64 MPDUs of 11,454        640 cycles after receive end          top-level test
octets with CCMP
saturated AC_BE goodput, worked examples 1, 3     within 1% of S_max at the measured    top-level test
                                                  mean backoff
error soak over 5,000 MSDUs on 16 sessions        delivered once and in order or        top-level test
                                                  reported dropped, resync 99%
================================================  ====================================  ======================

Review cases without a test yet
-------------------------------

These cases of the design review wait for the units that own them. Each will
get a top-level test when its unit lands.

=====  ==================================================================
case   test to add
=====  ==================================================================
DR-1   rekey of key ID 0 with a ready plan, staged MPDUs and pending
       retries, rekey through key ID 1 without loss, receive rekey with
       MPDUs held in reorder
R-2    one saturated BE session of 11,454-octet MPDUs, a block ack
       reporting an early SN missing, the category keeps contending
R-3    key write with SNs 0 to 9 staged and 10 to 63 planned, every MPDU
       delivered at the receiver
R-4    group frames under one key from two categories in reverse order,
       both delivered
=====  ==================================================================

Mutants
-------

``dv/mutants/mutants.tsv`` lists one-line faults planted on purpose to test
the tests. These are deliberate test bugs, applied only to a copy of the tree
by ``dv/mutants/run.py``, never to the product. ``dv/mutants/draw.py`` draws
each unit's lines with ``shuf`` and picks the fault from a fixed list of
operators. A mutant is killed when its test fails or its cycle watchdog fires.
A mutant that does not build, or whose line has gone, leaves the table.

``make mutants`` runs every row of the units whose own tests pass. A survivor
fails the run unless it is waived in ``dv/mutants/waivers.tsv`` with its
reason. At most two rows may be waived, and a waived row must be equivalent
to the original line in every reachable state.
