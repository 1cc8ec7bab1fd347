Scratchpad
==========

The scratchpad (``snr_spad``) holds ``SPAD_BYTES`` of on-chip SRAM as 64-byte
lines in 16 single-port banks of 512 bits. Ten requesters reach it through
ports of the same shape, and each bank serves one of them per cycle. The
array-side traffic of a GEMM (two operand read streams and one result write
stream) runs at one line per cycle on each stream, alongside DMA and vector
traffic, as long as the streams fall in different banks.

=========================  ===============  ===============
                           small            large
=========================  ===============  ===============
``SPAD_BYTES``             262,144          2,097,152
lines                      4,096            32,768
line address bits          12               15
rows per bank              256              2,048
ASAP7 macros per bank      1 deep, 2 wide   8 deep, 2 wide
=========================  ===============  ===============

Ports
-----

Every requester has a valid/ready request carrying a ``spad_req_t`` (line,
write flag, 64-bit byte mask, 512-bit data) and, if it reads, a response
valid with a 512-bit line. Port numbers follow ``spad_port_e``.

====  ==========  ======  ================================
port  name        kind    user
====  ==========  ======  ================================
0     ``STG_A``   read    operand stager, A operand
1     ``STG_B``   read    operand stager, B operand
2     ``ARR_W``   write   matrix array results
3     ``VEC_R``   read    vector unit
4     ``VEC_W``   write   vector unit
5     ``OPT_R``   read    optimizer
6     ``OPT_W``   write   optimizer
7     ``DMA_R``   read    DMA, scratchpad to memory
8     ``DMA_W``   write   DMA, memory to scratchpad
9     ``CP_R``    read    command processor
====  ==========  ======  ================================

Write ports issue only writes and never see a response. Their response
outputs are tied to zero. A read port may also write, and gets no response
for it.

The rules at a port are:

* A request is transferred in a cycle where valid and ready are both high.
  Ready can depend on valid in the same cycle.
* A request that is not taken must be held, with valid high and every field
  unchanged, until it is taken.
* The read data of a request taken in cycle ``t`` is presented with
  ``rsp_valid`` high in cycle ``t + 4`` (``SPAD_RD_LAT``). Responses come in
  request order and cannot be stalled, so a requester must have room for
  every read it has in flight.
* Line address bits above the build's line address width are ignored.
  Requesters must stay below ``SPAD_BYTES / 64``.
* The mask applies to writes only. A mask of all ones is a full write, and
  any other mask, zero included, is a partial write.

Bank map
--------

A line address ``a`` of ``n`` bits maps to:

* bank ``a[3:0] ^ a[7:4] ^ a[11:8] ^ ...``, the XOR of every 4-bit group of
  the ``n`` address bits, with the top group zero-extended;
* row ``a[n-1:4]`` within that bank.

The map is one-to-one, because the low four bits can be recovered from the
bank and the row. Rows of a tensor with a power-of-two pitch spread over the
banks instead of landing in one. Two neighbouring lines can still share a
bank (lines 0x7F and 0x80 both go to bank 8), which costs one cycle when
both are requested together.

Arbitration and ordering
------------------------

Each bank has its own round-robin arbiter over the ten ports. A port
requests the bank its line maps to. In each cycle in which the bank is open,
it grants the first requesting port found by counting upward, cyclically,
from the port after the one it granted last. After reset the search starts at
port 0. The pointer moves only on a grant, and a closed bank grants nothing.
A bank is closed while reset is asserted and in the cycle after it grants a
partial write. A partial write therefore costs two bank cycles and every
other request one.

A waiting port is granted after at most nine grants to other ports of the
same bank, so it waits at most 18 cycles when every other grant is a
partial write.

Ordering between ports follows from one access per bank per cycle:

* A read sees every write to its line that was granted in an earlier cycle,
  whichever port made it.
* A read granted before a write to the same line returns the old data.
* Two requests to one line are never granted in the same cycle, because
  they go to the same bank. Requests of different ports that are presented
  in the same cycle are served in arbiter order, and programs must not
  depend on that order.
* Each port's own requests are served, and its reads answered, in order.

Pipeline
--------

A request goes through these stages, each ending in a register:

=====  ==========================================================
cycle  work
=====  ==========================================================
t      bank decode, arbitration, winner select into the bank register
t+1    RAM access from the bank register
t+2    RAM output into the bank output register
t+3    bank output to the port's response register
t+4    response presented at the port
=====  ==========================================================

A partial write is read at ``t+1``. At ``t+2`` the bank merges the masked
bytes of the request over the RAM output and writes the result to the same
row. The bank register keeps the request through both cycles, and the
arbiter grants nothing at ``t+1``, so no other access falls between the read
and the write of the merge. The merge path runs from the macro output
through the row and byte multiplexers to the macro input. The macro's
0.22 ns clock-to-output and 0.05 ns setup leave the rest of the 3.1 ns cycle
for that logic and its wiring.

RAM
---

Each bank is one ``snr_ram_sp`` of ``SPAD_BYTES / 1024`` rows by 512 bits.
In simulation and elaboration it is a behavioural array. With ``SNR_ASAP7``
defined, the wrapper builds any array over 4,096 bits from
``fakeram7_256x256`` macros, 256 rows by 256 bits, tiled in depth and width.
The row select of the last access is registered with it and steers the read
multiplexer. Smaller arrays stay as flops. The wrapper's read data is
defined only in the cycle after a read, and the bank uses it only then.

Reset
-----

Reset clears the arbiters, the bank registers' valid bits, the partial-write
state and every response valid. Requests in flight are dropped and their
responses are never presented. A write granted in the cycle before reset
asserts (or, for a partial write, in either of the two cycles before) may or
may not reach the RAM. RAM contents are kept. No port is ready while reset
is asserted. A request presented in the first cycle after reset is
arbitrated and served normally.

Assertions
----------

``snr_spad_chk`` is bound to ``snr_spad`` and checks, on every port: ready
only with valid, a held request that does not change, lines in range, the
read latency, and no read or response on a write port. On every bank it
checks one transfer per cycle and no transfer in the cycle after a partial
write. During reset it checks that no port is ready and no response is
valid. The bound checkers of ``snr_rr_arb`` and ``snr_ram_sp`` add a one-hot
grant, fairness within N grants, and known, in-range RAM addresses.

Verification
------------

The unit testbench in ``dv/unit/spad`` is a C++ Verilator harness around
``snr_spad``. It models the bank map, the arbiter and the line memory from
this document, and checks ready on every port in every cycle, and the
valid, timing and data of every response. It runs the small build with the
behavioural RAM and the large build with the ``SNR_ASAP7`` tiling over a
model of the macro, from random initial state, with assertions on and one
fixed seed. Its phases are:

* a fill of every line through the four write ports;
* random traffic on all ten ports with random request rates, half of it on
  a few hot lines, and full, partial, single-byte and empty masks;
* every port on two banks, then every port on one line, so partial and full
  writes race reads and each other;
* two stager read streams, the array write stream, DMA writes and vector
  reads on disjoint banks for 2,000 cycles, each required to move 2,000
  lines;
* forty resets in mid-traffic, with requests held through reset on some and
  every idle port requesting in the first cycle after it;
* random traffic after the resets.

Each phase drains its traffic, and a port waiting more than 64 cycles fails
the run. Both builds pass with seed 1 (``make -C dv/unit/spad run``).
