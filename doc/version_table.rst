Tensor version table
====================

The tensor version table (``snr_tvt``) holds the 64 tensor entries, their
committed and dirty bits and the inference pin, and resolves each DMA op
to a memory region. The entry kinds, the resolution rules and the commit
rules are in the interface specification, section "Tensor version table".
This note covers how the unit is built and the choices the specification
leaves to it.

Every entry is held in flops: its kind, two region bases in 64-byte units,
a size in 64-byte units, and the committed, dirty and pin bits. The kind,
committed, dirty and pin bits are reset. Bases and sizes are not, because
every use of them is qualified by the kind.

Overlap checks never search a RAM. A scan engine (``snr_tvt_scan``) reads
four entries a cycle from the flops, in 16 cycles for the whole table, and
compares their regions with up to two probe ranges in a three-stage
pipeline (select, region ends, compare). Programming and absolute reads
use the same engine. Neither is on a throughput path.

Ports
-----

==========================  =====  ===================================================
port                        dir    use
==========================  =====  ===================================================
``cp_tt_prog_valid``        in     one-cycle programming request
``cp_tt_prog``              in     index, kind, both bases and size
``tt_cp_prog_done``         out    one-cycle pulse when the request is finished
``tt_cp_prog_status``       out    status of the last request, valid with the pulse
``cp_tt_ring_base/bytes``   in     the two ring regions, checked at programming
``cp_tt_pin``               in     copy every committed bit into the pin
``cp_tt_commit``            in     flip the committed bit of every dirty entry
``cp_tt_discard``           in     clear every dirty bit
``tt_cp_committed``         out    committed bits
``tt_cp_dirty``             out    dirty bits
``dma_tt_req_*``            in     resolution request, valid/ready
``tt_dma_rsp_*``            out    one-cycle resolution answer
==========================  =====  ===================================================

Programming
-----------

A request is latched when ``cp_tt_prog_valid`` is high and none is
pending. The command processor must send no other request until
``tt_cp_prog_done``, and the checker asserts this. It also decides
``busy``: it sends no request while a job is active, so the table never
answers ``TT_PROG_BUSY``. The done pulse comes 23 cycles after the request.

The status is decided in this order:

#. Kind 0 (invalid) is ``ok`` and makes the entry invalid.
#. ``bad`` for kind 3. For kind 1 or 2 it is also ``bad`` when base 0 is not
   a multiple of 64, the size is 0 or not a multiple of 64, or region 0 ends
   past ``2^40``. For kind 2 the same holds for base 1 and region 1.
#. ``overlap`` if the two regions of a versioned entry overlap each other,
   if a region overlaps a ring ``[base, base + bytes)`` whose byte count is
   not 0, or if a region overlaps a region of another valid entry. A
   scratch entry has only region 0, and its base 1 is neither checked nor
   used. The entry being programmed is left out, so it can be moved onto
   part of its own old regions.
#. Otherwise ``ok``.

Regions that only touch do not overlap. When the status is ``ok`` the
entry is written and its committed, dirty and pin bits are cleared. Any
other status leaves the table unchanged.

Resolution
----------

The DMA sends one request per op with the entry, the class, the access
(write for a store), the absolute flag, the offset and the footprint
length. The answer gives the region base (0 for an absolute read) and an
error code. For an access through an entry the checks are, in order:

#. ``ERR_ENTRY`` if the entry is invalid.
#. ``ERR_VER_WRITE`` for an inference write to a versioned entry.
#. ``ERR_BOUNDS`` if ``offset + length`` is above the size, computed in 41
   bits.

The region follows the table in the specification. A scratch entry always
gives region 0. A training write to a versioned entry gives the region that
is not committed and sets the entry's dirty bit in the cycle of the answer,
even if the op is later stopped or fails.

An absolute read fails with ``ERR_ABS_READ`` if ``[offset, offset + length)``
overlaps either region of any versioned entry. An absolute write answers
``ERR_BAD_OP``, although the DMA never sends one.

A request through an entry is answered 3 cycles after it is taken, and an
absolute read 20 cycles after. A request is not taken while a programming
request is pending or running.

Versions
--------

``cp_tt_pin``, ``cp_tt_commit`` and ``cp_tt_discard`` act in the cycle they
are high. Commit sets every committed bit to ``committed xor dirty`` and
clears every dirty bit. Discard clears every dirty bit. The pin takes the
committed bits as they are before that cycle's edge.

The command processor never raises commit and discard together, never
raises pin with commit, and never commits or discards in the cycle a
training write is resolved. If a commit or discard did meet a resolution,
the dirty bit of that write would be cleared, and the write would still go
to the region that was not committed before the commit. Each of these rules
is asserted.

Assertions
----------

``snr_tvt_chk`` is bound to ``snr_tvt``. It checks:

* committed bits change only in the cycle after a commit, or for an entry
  being programmed, and a commit flips exactly the dirty entries,
* commit and discard never together, pin never with commit, and neither
  commit nor discard in the cycle a training write sets a dirty bit,
* dirty bits only on versioned entries,
* a training write never resolves to the committed region and always
  leaves its entry dirty, a training read always resolves to the committed
  region, and an inference read always resolves to its pinned version,
* an absolute answer carries no base,
* one programming request at a time, and a done pulse only for a pending
  request.

Verification
------------

The table is verified together with the DMA in ``dv/unit/dma`` (see the
DMA note). Programming is compared request by request with the reference
model, including every bad and overlap case, rings, reprogramming an entry
over its own regions, and 500 random requests in a small address range so
that most of them overlap. Resolution is checked through the data that the
DMA moves: training reads of the committed region, training writes to the
shadow, inference reads through an old and a new pin, commit, discard and
reprogramming, and every resolution error.
