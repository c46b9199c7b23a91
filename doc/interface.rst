Angrboda-IME interface specification
====================================

Angrboda-IME encrypts and authenticates the traffic between a coherent fabric
and one DDR5 memory controller, and is placed in front of the controller's
AXI4 port. Requests arrive on a 512-bit AXI4 subordinate port (``s_axi``) and
leave on a 512-bit AXI4 manager port (``m_axi``). Software reaches the
registers, the key slots and the command queue through an APB4 port. One clock
and one reset serve the whole block.

Addresses outside the protected range pass through unchanged. Inside the
protected range every access is split into 64-byte line operations, and each
line is handled by the mode of its 4 KiB page: bypass, AES-XTS, AES counter
mode with a MAC and a counter tree, or write-once with an address-bound MAC.
The mode and key ID of a page come from a page table in protected memory, and
the rules for each key ID come from a policy table beside it. The engine walks
both tables itself and caches them.

This manual covers everything that can be observed at the ports and registers.
The transaction-level reference model and the top-level tests are written from
it, and where the RTL and this manual disagree, the manual decides which one
is changed.

Parameters and builds
---------------------

.. list-table::
   :header-rows: 1
   :widths: 16 8 10 14 52

   * - Parameter
     - Type
     - Default
     - Legal values
     - Effect
   * - ``EnableTree``
     - bit
     - 1
     - 0, 1
     - Counter mode, counter tree, metadata cache and re-encryption
   * - ``EnableAes256``
     - bit
     - 1
     - 0, 1
     - 256-bit data keys
   * - ``SIdWidth``
     - int
     - 8
     - 8 to 12
     - ID width of ``s_axi``. ``m_axi`` IDs are ``SIdWidth + 2`` bits wide
   * - ``McacheKiB``
     - int
     - 32
     - 8, 16, 32
     - Metadata cache size in KiB. The layout flow builds 8. It has no effect
       while ``EnableTree`` is 0

Two builds are shipped and verified: the default build (both enables set) and
the minimal build (both enables clear). Other combinations elaborate but are
not verified.

The minimal build is an XTS engine with write-once MACs. Compared with the
default build it differs as follows:

* Page entries in counter mode are refused (error type 10).
* Page entries in bypass mode inside the protected range are refused (error
  type 10). Otherwise a replayed table line could turn a tenant page into
  plaintext.
* Loads of 256-bit keys are refused.
* The metadata region holds MAC lines only, and there is no metadata cache.
* Write-once lines and table lines carry an address-bound MAC with zero
  counters, and a write-once line's written state is a flag in its MAC line.
  The minimal build therefore catches splicing and relocation, but not replay
  of data lines, written flags or table lines.
* An uninitialized write-once page cannot be told apart from an initialized
  one. Its lines fail their MAC check when read.

Ports
-----

Every port is synchronous to ``clk_i``. The AXI signals follow the AMBA AXI
Protocol Specification (AXI4) and the APB signals the AMBA APB Protocol
Specification (APB4). Widths in the following tables are in bits.

Clock, reset and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 8 8 66

   * - Signal
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock of the whole block, 425 MHz target
   * - ``rst_ni``
     - in
     - 1
     - Reset, active low. Asserted asynchronously, released synchronously to
       ``clk_i`` by the SoC's reset synchronizer
   * - ``irq_o``
     - out
     - 1
     - Level interrupt, driven from a register (see ``IRQ_STATUS``)

AXI4 subordinate
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 12 58

   * - Signal
     - Dir
     - Width
     - Description
   * - ``s_axi_awvalid_i``
     - in
     - 1
     - Write address valid
   * - ``s_axi_awready_o``
     - out
     - 1
     - Write address ready
   * - ``s_axi_awid_i``
     - in
     - SIdWidth
     - Write ID
   * - ``s_axi_awaddr_i``
     - in
     - 48
     - Byte address
   * - ``s_axi_awlen_i``
     - in
     - 8
     - Beats minus one
   * - ``s_axi_awsize_i``
     - in
     - 3
     - Bytes per beat, log2 (0 to 6)
   * - ``s_axi_awburst_i``
     - in
     - 2
     - FIXED, INCR or WRAP
   * - ``s_axi_awlock_i``
     - in
     - 1
     - Exclusive access
   * - ``s_axi_awcache_i``
     - in
     - 4
     - Memory attributes
   * - ``s_axi_awprot_i``
     - in
     - 3
     - Protection attributes
   * - ``s_axi_awqos_i``
     - in
     - 4
     - Quality of service
   * - ``s_axi_wvalid_i``
     - in
     - 1
     - Write data valid
   * - ``s_axi_wready_o``
     - out
     - 1
     - Write data ready
   * - ``s_axi_wdata_i``
     - in
     - 512
     - Write data. Byte lane ``b`` is bits ``8b+7:8b``
   * - ``s_axi_wstrb_i``
     - in
     - 64
     - Byte strobes
   * - ``s_axi_wlast_i``
     - in
     - 1
     - Last beat of the burst
   * - ``s_axi_bvalid_o``
     - out
     - 1
     - Write response valid
   * - ``s_axi_bready_i``
     - in
     - 1
     - Write response ready
   * - ``s_axi_bid_o``
     - out
     - SIdWidth
     - Write response ID
   * - ``s_axi_bresp_o``
     - out
     - 2
     - Write response
   * - ``s_axi_arvalid_i``
     - in
     - 1
     - Read address valid
   * - ``s_axi_arready_o``
     - out
     - 1
     - Read address ready
   * - ``s_axi_arid_i``
     - in
     - SIdWidth
     - Read ID
   * - ``s_axi_araddr_i``
     - in
     - 48
     - Byte address
   * - ``s_axi_arlen_i``
     - in
     - 8
     - Beats minus one
   * - ``s_axi_arsize_i``
     - in
     - 3
     - Bytes per beat, log2
   * - ``s_axi_arburst_i``
     - in
     - 2
     - FIXED, INCR or WRAP
   * - ``s_axi_arlock_i``
     - in
     - 1
     - Exclusive access
   * - ``s_axi_arcache_i``
     - in
     - 4
     - Memory attributes
   * - ``s_axi_arprot_i``
     - in
     - 3
     - Protection attributes
   * - ``s_axi_arqos_i``
     - in
     - 4
     - Quality of service
   * - ``s_axi_rvalid_o``
     - out
     - 1
     - Read data valid
   * - ``s_axi_rready_i``
     - in
     - 1
     - Read data ready
   * - ``s_axi_rid_o``
     - out
     - SIdWidth
     - Read data ID
   * - ``s_axi_rdata_o``
     - out
     - 512
     - Read data
   * - ``s_axi_rresp_o``
     - out
     - 2
     - Read response
   * - ``s_axi_rlast_o``
     - out
     - 1
     - Last beat of the burst
   * - ``s_axi_ruser_o``
     - out
     - 1
     - Poison. Set on a beat whose data failed a check, see `Errors`_

The subordinate port has no region or other user signals. A W beat is accepted
only after the AW of its burst has been accepted, at the earliest in the cycle
after that AW handshake. W beats offered before their AW wait with
``s_axi_wready_o`` low.

AXI4 manager
~~~~~~~~~~~~

The manager port carries the same signals with the directions reversed, an ID
of ``SIdWidth + 2`` bits and no user signals: ``m_axi_awvalid_o``,
``m_axi_awready_i``, ``m_axi_awid_o``, ``m_axi_awaddr_o``, ``m_axi_awlen_o``,
``m_axi_awsize_o``, ``m_axi_awburst_o``, ``m_axi_awlock_o``,
``m_axi_awcache_o``, ``m_axi_awprot_o``, ``m_axi_awqos_o``, ``m_axi_wvalid_o``,
``m_axi_wready_i``, ``m_axi_wdata_o``, ``m_axi_wstrb_o``, ``m_axi_wlast_o``,
``m_axi_bvalid_i``, ``m_axi_bready_o``, ``m_axi_bid_i``, ``m_axi_bresp_i``,
``m_axi_arvalid_o``, ``m_axi_arready_i``, ``m_axi_arid_o``, ``m_axi_araddr_o``,
``m_axi_arlen_o``, ``m_axi_arsize_o``, ``m_axi_arburst_o``, ``m_axi_arlock_o``,
``m_axi_arcache_o``, ``m_axi_arprot_o``, ``m_axi_arqos_o``, ``m_axi_rvalid_i``,
``m_axi_rready_o``, ``m_axi_rid_i``, ``m_axi_rdata_i``, ``m_axi_rresp_i`` and
``m_axi_rlast_i``. Address, data, strobe, length, size, burst, lock, cache,
protection and QoS widths are those of ``s_axi``.

Every R beat and B response is registered as it is taken, and
``m_axi_rready_o`` and ``m_axi_bready_o`` depend on no input. The inputs
``m_axi_arready_i``, ``m_axi_awready_i`` and ``m_axi_wready_i`` drive only
registers, so no ``m_axi`` input reaches an output of the block in the same
cycle.

The two upper ID bits form a class tag.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Tag
     - Requests
   * - 0
     - Bypass. The lower ``SIdWidth`` bits are the initiator's ID
   * - 1
     - Data lines of user operations, table lines and page initialization
   * - 2
     - Metadata: MAC lines, counter blocks and tree nodes
   * - 3
     - Data lines of re-encryption sweeps (default build)

Under tags 1 to 3 the lower bits are chosen by the engine, and no two
outstanding requests on one channel share an ID. The memory controller may
therefore reorder engine traffic freely. It must keep the AXI4 same-ID order
for bypass traffic.

Engine requests (tags 1 to 3) have the following attributes.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value
   * - address
     - 64-byte aligned, the same physical address as seen on ``s_axi``
   * - length, size, burst
     - 0 (one beat), 6 (64 bytes), INCR
   * - lock
     - 0
   * - cache
     - ``4'b0011`` (normal, non-cacheable, bufferable)
   * - prot, qos
     - ``3'b000`` and 0. The attributes of the user request are not carried
       to its line operations
   * - strobes
     - All set, except on a partial write to a bypass-mode page, which sets
       the bytes being written, and on a MAC-line write. A MAC-line write sets
       the 7-byte MAC fields being written and, for a write-once line in the
       minimal build, the line's flag byte

APB4 subordinate
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - Signal
     - Dir
     - Width
     - Description
   * - ``apb_psel_i``
     - in
     - 1
     - Select
   * - ``apb_penable_i``
     - in
     - 1
     - Access phase
   * - ``apb_pwrite_i``
     - in
     - 1
     - Write
   * - ``apb_paddr_i``
     - in
     - 12
     - Byte address. Bits 1:0 are ignored
   * - ``apb_pwdata_i``
     - in
     - 32
     - Write data
   * - ``apb_pstrb_i``
     - in
     - 4
     - Write byte strobes
   * - ``apb_pprot_i``
     - in
     - 3
     - Ignored. The APB fabric must restrict this port to trusted software
   * - ``apb_prdata_o``
     - out
     - 32
     - Read data
   * - ``apb_pready_o``
     - out
     - 1
     - Asserted in the first cycle of every access phase (no wait states)
   * - ``apb_pslverr_o``
     - out
     - 1
     - Error, see `Register access`_

Address decode
--------------

The decode uses the range registers as they currently read. Let
``P = 1 << RANGE.LOG2`` be the size of the protected range, ``PBASE``,
``MBASE`` and ``TBASE`` the protected, metadata and table bases, and
``o = addr & (P - 1)`` the offset of an address in the protected range.

.. list-table::
   :header-rows: 1
   :widths: 16 40 22 22

   * - Region
     - Addresses
     - Enabled
     - Disabled
   * - protected range
     - The P-aligned block that holds ``PBASE`` (``PBASE`` to
       ``PBASE + P - 1`` once ``LOCK`` is set), less the table region
     - Line operations by page mode
     - SLVERR, not logged
   * - table region
     - ``TBASE`` to ``TBASE + (P >> 12) + 4095``
     - SLVERR, not logged
     - SLVERR, not logged
   * - metadata region
     - ``MBASE`` to ``MBASE + M - 1``
     - SLVERR, not logged
     - SLVERR, not logged
   * - bypass
     - Every other address
     - Forwarded unchanged
     - Forwarded unchanged

The metadata region has size ``M = (P >> 3) + (P >> 6) + (P >> 8)`` in the
default build and ``M = P >> 3`` in the minimal build. This covers the
structures listed under `Memory layout`_ with room to spare, and the spare
bytes are never accessed. While ``RANGE.LOG2`` lies outside 24 to 36 (its reset
value is 0) the block decodes no protected range, no table region and no
metadata region, and every address is bypass.

``CTRL.LOCK`` can be set only if the configuration is consistent:

* ``RANGE.LOG2`` lies in 24 to 36, so P is 16 MiB to 64 GiB.
* ``PBASE`` and ``MBASE`` are multiples of P and differ. Because M is smaller
  than P, the metadata region then lies outside the protected range.
* ``TBASE`` is a multiple of 4 KiB, and the table region lies inside the
  protected range.

The configuration registers cannot change after ``LOCK`` is set, so the decode
is fixed from then until reset. ``CTRL.ENABLE`` can be set only while
``LOCK`` is set.

Every region boundary is a multiple of 4 KiB. A burst that keeps the AXI4
4 KiB rule therefore lies in one region and, inside the protected range, in
one page.

Refused bursts
~~~~~~~~~~~~~~

A burst that breaks one of the following AXI4 rules is answered with DECERR on
every beat, whatever its address, and is neither forwarded nor logged:

* an INCR burst that crosses a 4 KiB boundary,
* a burst of type 3 (reserved),
* a size above 6,
* a WRAP burst whose length is not 2, 4, 8 or 16 beats, or whose address is
  not aligned to its beat size,
* a FIXED burst longer than 16 beats.

These checks also decide the case of a burst that would cross from one region
into another: it has to cross a 4 KiB boundary, so it is refused with DECERR
as a whole and no part of it reaches memory.

A refused read returns ``len + 1`` beats of zero data. A refused write takes
all its W beats and then returns one B. Neither touches memory. Refusals keep the
per-ID order of `Ordering`_.

Line operations
~~~~~~~~~~~~~~~

A burst in the protected range is split into line operations, one for each
maximal run of consecutive beats that fall in one 64-byte line. An INCR burst
gives one operation per line it touches, in address order. A FIXED burst gives
one operation. A WRAP burst gives one operation per line in beat order, and
when its wrap window spans more than one line and it starts inside a line, that
line is touched at the start and at the end of the burst and gets two
operations.

All burst types, sizes from 1 to 64 bytes, unaligned INCR start addresses and
any strobe pattern are supported. Strobes outside the active byte lanes of a
narrow beat are ignored. The beats of one write operation are merged in beat
order, so a later beat overwrites an earlier one under its strobes. A write
operation whose merged strobes cover all 64 bytes is a full-line write, any
other is a partial write. A write operation with no strobe set is checked
against the page's policy like any write (types 13, 11, 10, 7, 8 and 14) but
changes neither memory nor counters. It reads no line or counter block, so it
never gets type 12 or 9, and it does not count as a write-once line's write.

Every R beat of a protected read carries the whole 64-byte line that holds its
address, and the initiator uses the active lanes. Exclusive accesses in the
protected range are handled as normal accesses and get OKAY, never EXOKAY.
Bypass bursts, exclusive ones included, are forwarded with every field
unchanged except the ID, which gets tag 0.

Because a burst lies in one page, all its line operations share one page
entry and one policy.

Memory layout
-------------

The engine keeps three kinds of structure in memory: page and policy tables in
the table region, MAC lines, and (in the default build) counter blocks and
tree nodes in the metadata region. All offsets are shifts of the protected
offset ``o``, and every multi-byte field is little-endian. Line index always
means a physical byte address shifted right by 6.

MAC lines
~~~~~~~~~

Every protected data line has a 56-bit MAC. The MAC line for offset ``o`` is at
``MBASE + ((o >> 9) << 6)`` and serves the group of eight lines from
``o & ~0x1FF``. Line ``k = (o >> 6) & 7`` of the group keeps its MAC in bytes
``7k`` to ``7k + 6``, MAC byte 0 first. Bytes 56 to 63 are spare.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Build
     - Use of bytes 56 to 63
   * - default
     - In the first MAC line of each page (``o & 0xE00`` zero), bytes 56 to 62
       hold the MAC of the page's counter block. Byte 63 of every MAC line,
       and bytes 56 to 62 of the other MAC lines, are never written and never
       checked
   * - minimal
     - On a write-once page, byte ``56 + k`` holds the written flag of line
       ``k`` of the group in its bit 0 (1 = written). Bits 1 to 7 of these
       bytes are written as zero and are not checked. Each line's write
       updates only its own MAC and flag byte

MAC lines are not covered by the tree. A counter block's MAC is bound to its
parent's counter, so a replayed counter block and MAC are caught by the
parent.

Counter blocks
~~~~~~~~~~~~~~

In the default build every page has a 64-byte counter block at
``MBASE + (P >> 3) + ((o >> 12) << 6)``. Bytes 0 to 7 hold the page's 64-bit
major counter. The 64 seven-bit minor counters follow from bit 64 of the
block, where bit ``b`` of the block is bit ``b & 7`` of byte ``b >> 3``. The
minor of line ``j = (o >> 6) & 63`` of the page occupies bits ``64 + 7j`` to
``70 + 7j``. The block has no MAC field. Its MAC is in its page's first MAC
line.

Tree nodes
~~~~~~~~~~

Tree levels follow the counter blocks, level 1 first. A node holds eight
56-bit counters at bytes ``7i`` to ``7i + 6`` (``i`` = 0 to 7), its MAC at
bytes 56 to 62, and zero in byte 63. Level ``k`` starts at ``B(k)``, where

* ``B(1) = MBASE + (P >> 3) + (P >> 6)``,
* ``B(k + 1) = B(k) + (P >> (6 + 3k))``.

The level-``k`` node on the path of offset ``o`` has index
``n(k) = o >> (12 + 3k)`` and address ``B(k) + (n(k) << 6)``. Its counter for
its child on that path is counter ``(o >> (9 + 3k)) & 7``, which for ``k = 1``
is the counter of the page's counter block. Levels are added until a level has
at most eight nodes. The on-chip root holds the eight 56-bit counters of that
top level, and top-level node ``n`` uses root counter ``n``.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - ``RANGE.LOG2``
     - Node levels
     - Nodes in the top level
   * - 24
     - 3
     - 8
   * - 25, 26, 27
     - 4
     - 2, 4, 8
   * - 28, 29, 30
     - 5
     - 2, 4, 8
   * - 31, 32, 33
     - 6
     - 2, 4, 8
   * - 34, 35, 36
     - 7
     - 2, 4, 8

At 64 GiB that makes eight in-memory levels counting the counter blocks.

Page table
~~~~~~~~~~

The page table starts at ``TBASE`` and holds one byte per 4 KiB page of the
protected range, ``P >> 12`` bytes in all. The entry of offset ``o`` is the
byte at ``TBASE + (o >> 12)``, so one 64-byte table line covers 64 pages
(256 KiB).

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Bits
     - Field
     - Meaning
   * - 7:6
     - mode
     - 0 bypass, 1 XTS, 2 counter, 3 write-once
   * - 5:0
     - key ID
     - Key slot and policy entry of the page

The entries of the pages that hold the table region itself are ignored.

Policy table
~~~~~~~~~~~~

The policy table follows the page table at ``TBASE + (P >> 12)``. It holds
8 bytes for each of the 64 key IDs (512 bytes), key ID ``k`` at
``TBASE + (P >> 12) + (k << 3)``. The rest of that 4 KiB page is reserved.

.. list-table::
   :header-rows: 1
   :widths: 10 10 16 64

   * - Byte
     - Bits
     - Field
     - Meaning
   * - 0
     - 0
     - enable
     - 1 permits access under this key ID
   * - 0
     - 1
     - contain
     - Failure action: 0 continue, 1 contain the key ID
   * - 0
     - 2
     - key256
     - 1 refuses a page in modes 1 to 3 whose key slot holds a 128-bit key
   * - 1
     - 3:0
     - modes
     - Bit ``m`` permits page mode ``m``

Every other bit is reserved, must be written as zero and is ignored.

Table-line protection
~~~~~~~~~~~~~~~~~~~~~

Table lines are stored in plaintext and carry a MAC in their MAC line like any
protected line. They are handled under a fixed internal policy, whatever the
page table says about their pages. In the default build a table line gets a
Carter-Wegman tag under its table page's major and minor counters, and table
pages are covered by the tree and re-encrypted on overflow like counter pages.
In the minimal build a table line gets an address-bound tag with zero
counters. Table lines are written only by ``TABLE_WRITE``, by page
initialization and, in the default build, by re-encryption sweeps.

Cryptography
------------

All AES inputs and outputs are 16-byte strings, byte 0 first into AES (FIPS
197). A 64-byte line is the string of its bytes in address order, and block
``j`` (``j`` = 0 to 3) is bytes ``16j`` to ``16j + 15``. In the definitions
below ``L`` is a line's index as a 6-byte little-endian field (42 bits used,
upper bits zero), ``M`` is the page's major as an 8-byte little-endian field
and ``m`` is the line's minor as one byte.

Keys
~~~~

Each of the 64 key slots holds K1 (data) and K2 (tweak) of one size, AES-128
or AES-256. The integrity key Ki is one AES-128 key for the whole engine, and
``H = AES_Ki(0^128)``.

Page modes
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 40 46

   * - Mode
     - Stored data
     - Integrity
   * - 0 bypass
     - Plaintext
     - None
   * - 1 XTS
     - AES-XTS under K1 and K2
     - None
   * - 2 counter
     - Plaintext XOR keystream under K1
     - Carter-Wegman tag, counters covered by the tree
   * - 3 write-once
     - AES-XTS under K1 and K2
     - Address-bound tag, one write per line per initialization

XTS pages carry no MAC, because a MAC fetch per line would take the memory
bandwidth that the XTS throughput target needs.

XTS
~~~

XTS follows IEEE Std 1619 with a data unit of one 64-byte line. The tweak is
the line index as a 16-byte little-endian value. So ``T = AES_K2(tweak)`` and
``C_j = AES_K1(P_j xor T·α^j) xor T·α^j`` for blocks 0 to 3, with α
multiplication as in the standard. A library XTS call with key ``K1 || K2``,
the 16-byte tweak as IV and the 64-byte line gives the same result. Software
must load different K1 and K2, as the standard requires. The engine does not
check this, and common library implementations refuse equal halves.

Counter mode
~~~~~~~~~~~~

The keystream of a line is four AES_K1 blocks. Block ``j`` has byte 0 equal to
``0x10 + j``, bytes 1 to 6 ``L``, bytes 7 to 14 ``M`` and byte 15 ``m``. The
stored line is the plaintext XORed with the 64-byte keystream (block 0 first).

GHASH and tags
~~~~~~~~~~~~~~

``GHASH_H(X)`` runs over exactly four blocks X0 to X3 of a 64-byte string, as
defined in NIST SP 800-38D, section 6.4: ``Y = 0``, then
``Y = (Y xor Xi)·H`` for each block in turn, in GCM bit order, with no length
block. So ``GHASH_H(X) = X0·H^4 xor X1·H^3 xor X2·H^2 xor X3·H``. A model can
check its GHASH against a library GCM: with key Ki, a 96-bit IV, AAD ``X`` and
no plaintext, the GCM tag equals ``GHASH_H(X)·H xor Lg·H xor AES_Ki(J0)``,
where ``Lg`` is the length block for 512 bits of AAD and ``J0`` is the IV
followed by ``00000001``.

``trunc56(Y)`` is bytes 0 to 6 of a 16-byte result, stored as MAC bytes 0 to 6.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Tag
     - Definition
   * - data line, counter mode
     - ``trunc56(GHASH_H(C) xor AES_Ki(D20))``, C the stored line
   * - table line, default build
     - ``trunc56(GHASH_H(T) xor AES_Ki(D22))``, T the stored (plaintext) line
   * - counter block or node
     - ``trunc56(GHASH_H(N) xor AES_Ki(D21))``, N the line with bytes 56 to 62
       zeroed (a counter block has no MAC field and is hashed whole)
   * - write-once line
     - ``trunc56(AES_Ki(GHASH_H(C) xor D30))``, C the stored XTS ciphertext
   * - table line, minimal build
     - ``trunc56(AES_Ki(GHASH_H(T) xor D31))``

The 16-byte blocks D20 to D31 are built as follows.

.. list-table::
   :header-rows: 1
   :widths: 10 10 28 32 20

   * - Block
     - Byte 0
     - Bytes 1 to 6
     - Bytes 7 to 14
     - Byte 15
   * - D20
     - 0x20
     - ``L``
     - ``M``
     - ``m``
   * - D21
     - 0x21
     - index of the metadata line, 6 bytes little-endian
     - bytes 7 to 13 the parent's 56-bit counter for the line, byte 14 zero
     - 0
   * - D22
     - 0x22
     - ``L``
     - ``M`` of the table page
     - ``m``
   * - D30
     - 0x30
     - ``L``
     - ``M`` (0 in the minimal build)
     - ``m`` (0 in the minimal build)
   * - D31
     - 0x31
     - ``L``
     - 0
     - 0

For a top-level node the parent's counter is its root counter.

Domain values
~~~~~~~~~~~~~

Every AES input that is not already hidden by a secret value starts with a
domain byte, so no two uses of one key share an input. The XTS tweak has no
domain byte because it is the only use of K2.

.. list-table::
   :header-rows: 1
   :widths: 14 12 74

   * - Byte 0
     - Key
     - Use
   * - 0x00
     - Ki
     - H, the all-zero block
   * - 0x10 to 0x13
     - K1
     - Keystream blocks 0 to 3
   * - 0x20
     - Ki
     - Pad of a counter-mode data line
   * - 0x21
     - Ki
     - Pad of a counter block or tree node
   * - 0x22
     - Ki
     - Pad of a table line in the default build
   * - 0x30
     - Ki
     - Address-bound block of a write-once line, XORed with the GHASH before
       encryption
   * - 0x31
     - Ki
     - Address-bound block of a table line in the minimal build, likewise
   * - (none)
     - K2
     - XTS tweak, the line index

Table lines use their own pad domain (0x22) rather than the data-line domain.
A page that once held tenant counter-mode data and is later part of the table
region cannot then pass its old tags off as table lines. The address-bound
blocks reach AES only after the XOR with a GHASH value, so their domain bytes
separate them only as far as that value is unknown, which holds while H is
secret. The address-bound tag encrypts the hash instead of adding a pad,
because in the minimal build the same (address, counter) input would serve
several contents, and a repeated pad would give H away.

Counters and re-encryption
--------------------------

This section applies to the default build.

An on-chip 64-bit counter source starts at 1 after reset (``CTRSRC``). Every
new major and every new node counter takes its current value, and the source
then advances by one. Node counters take the low 56 bits, so values never
repeat under one reset within 2^56 uses, more than five years at one use per
cycle. Keys must be loaded afresh after every reset, because the source
starts again at 1.

Majors and minors change as follows.

* Page initialization gives the page a new major and clears its minors. Every
  line is then written with zeros under minor 0.
* A committed write to a counter-mode line or a table line advances its minor
  by one. A write that is refused or dropped changes no counter.
* A write-once line's minor is its written state: 0 after initialization and
  1 after its one write. Write-once pages never overflow.
* A write to a line whose minor is 127 overflows the page. The page gets a new
  major, all its minors are cleared, the written line takes minor 1, and a
  re-encryption sweep rewrites every other line under the new major and
  minor 0.

A node counter advances when its child changes from clean to dirty in the
metadata cache, and that makes the node itself dirty, up to the first ancestor
that is already dirty. Counter blocks and nodes are written back lazily, on
eviction, each with its MAC under its parent's current counter for it. The
memory image of the metadata may therefore lag the engine's state by any
amount.

A node whose counter in its parent is zero has never been written back. It is
taken as all zero without a fetch, and so are its descendants. After reset the
root counters are zero, so the whole tree reads as zero and every page has
major 0. A counter-mode or write-once page with major 0 is uninitialized.

A sweep reads each remaining line of the page under the old counters, checks
it, and writes it under the new major. At most two pages are swept at a time.
User accesses to the page are served throughout. The page stays under sweep
until the B of the sweep's last write has returned. A write that would
overflow a page under sweep, or that finds both sweep contexts busy, waits
without holding up other metadata operations.

The sweep runs under the key ID and key size that the overflowing write used,
and under the ``contain`` bit of the policy that the write found. Its lines
make no policy check, so the sweep runs to its end when the key ID is
contained or retired meanwhile, and its lines never fail fast. ``KEY_RETIRE``
waits for every sweep under its key ID.

A line that fails its check during the sweep is not rewritten. It is logged
(type 1, cause write), the failure action of the copied ``contain`` bit
applies, and its next read fails. A sweep's data read that gets an error
response is issued once more. If the second read passes, nothing is logged
and ``RETRY_COUNT`` advances. If it fails too, type 3 is logged with cause
write, the line's address and the key ID, and the line is handled as a line
that failed its check, except that no key ID is contained.

A sweep's data write that gets an error B is written once more with the same
data while the line stays locked, so no other access to the line comes
between. If the second write passes, nothing is logged and ``RETRY_COUNT``
advances. If it fails too, type 5 is logged with cause write, the line's
address and the key ID, no key ID is contained, and the line holds unknown
data, so its next read fails its check (type 1).

A ``PAGE_INIT_FIRST`` and an overflow of another page of its group of eight
are ordered. The counter step of the command waits while a sweep of any page
of the group runs, and no sweep starts in the group from then until that step
has ended, passed or failed. An overflowing write that comes after a passed
step finds its page uninitialized (type 12), and one that comes after a
failed step fails as its path does (type 2 or 4).

A sweep of a table page runs under the table-line protection and holds no key
ID. Its lines are logged as table lines (type 13, without a key ID), they
contain no key ID, and ``KEY_RETIRE`` does not wait for the sweep.

The values that the counter source hands out depend on the internal order of
operations, so a model cannot predict them. It can read them from memory once
written back and check that no (line, major, minor) and no (metadata line,
parent counter) pair is used for two different contents.

Transactions
------------

Bypass
~~~~~~

A bypass request is forwarded to ``m_axi`` with its fields unchanged and the
ID extended by tag 0. Its R beats and B are returned with the memory's
response codes (EXOKAY included) and ``RUSER[0]`` zero. Bypass requests leave
in the order they were accepted on each address channel. The AW of a bypass
write is forwarded only when its first W beat is next on ``s_axi`` W, and its
beats then go to ``m_axi`` without any engine beat between them. On
``m_axi`` WLAST marks the beat that AWLEN gives, whatever the initiator drove.
No AW of any class is issued while the port has no room for its first W beat,
and each address channel is granted round robin over bypass, data, and the
metadata and re-encryption classes together. A bypass AW that waits at the
port, for room or for its turn, is therefore issued after at most two other
AWs. The bypass and protected paths share
one AW path in the engine, so a bypass AW accepted after a protected AW, and
its W beats, wait until the protected AW has been taken by a write tracker.
While every write tracker is busy, such a bypass write does not reach the
port, and engine AWs are issued meanwhile.

Protected reads
~~~~~~~~~~~~~~~

Each line operation reads its line from memory as soon as it is accepted,
before its hazards and its page entry are known. If the read turns out to be
refused, or to follow a write to the same line, its data is dropped, and in
the second case the line is read again after that write has completed. Memory
therefore sees reads that never reach the initiator, and reads have no side
effects there.

No line leaves the engine before it has passed every check of its page mode.
An XTS line is decrypted. A counter line is checked against its tag under the
verified counters and decrypted. A write-once line is checked against its
address-bound tag and decrypted. A bypass-mode line is returned as stored.
Each line's beats carry that line's response, so one burst can mix OKAY beats
with failed lines.

Protected writes
~~~~~~~~~~~~~~~~

A full-line write is encrypted and tagged under the page's mode and written
with one ``m_axi`` write. A partial write first reads and checks the line,
merges the new bytes and continues as a full-line write (read-modify-write),
except on a bypass-mode page, where it is written with its strobes and no
read. If the read inside a read-modify-write fails, the write is dropped (see
`Errors`_).

A line of a bypass-mode page is a line operation like any other. Its write,
full or strobed, holds the engine's lock on the line until its ``m_axi`` B
has returned, as every protected write does, so it keeps every rule of
`Ordering`_ for one protected line, AW order and whole-line writes included.
Only bypass traffic, outside the protected range, is ordered by the memory
controller alone.

A write-once line takes exactly one write, full or partial, after each page
initialization. Bytes that the write does not cover keep the zeros of
initialization. A second write is refused with type 9 and leaves the line
unchanged. Of two writes to one line, the second is the one whose AW was
accepted later, even while the first is still in flight. A WRAP burst that
touches the same line twice on a write-once page therefore has its second part
refused.

The B of a protected burst is sent only after every line of the burst has
received its ``m_axi`` B or has been refused or dropped. It is OKAY if every
line was written with an OKAY response, and SLVERR otherwise. Lines that
succeeded stay written when another line of the burst fails. In the minimal
build a write-once line's write also writes its MAC line, and the line counts
as written only when both have an OKAY B. If either fails, the engine writes
the MAC line once more, after both B responses, with the line's flag byte
cleared, and the burst's B waits for that write. If that write fails too, the
flag stays as memory holds it, so the line counts as written if its MAC-line
write had carried the flag. In the default build the MAC and counters go to
the metadata cache, and their later write-back is not covered
by the B.

Ordering
--------

A request is accepted at its address handshake. "Completed" means its last R
beat or its B has been sent.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - Writes to one protected line, any IDs
     - Take effect in the order their AWs were accepted, and within a burst in
       beat order. Each write operation replaces its bytes of the line as a
       whole. A line's memory write can already carry the bytes of later
       writes to the line
   * - Reads and writes of one protected line
     - The engine orders them in one sequence per line that keeps writes in AW
       order. A read is placed after every write that completed before the
       read was accepted, and before every write accepted after the read
       completed. A read never returns older data than a read of the same line
       accepted before it, and it returns the whole line as it stood at one
       point of the sequence. A write, or a sweep's line operation, that
       waits for reads of its line is placed ahead of every read of the line
       that reaches the engine's line lock while it waits, so reads that keep
       arriving hold it back only for the reads already in flight (at most
       64)
   * - Reads of one line
     - No order between them beyond the per-ID R order
   * - Sibling lines of one counter block, or of one MAC line
     - Independent. Counter and MAC updates are atomic read-modify-writes in
       the metadata pipeline, so none is lost. The order is free
   * - One ID on different paths (bypass, protected, refused)
     - A request whose ID has responses outstanding on another path waits,
       and its address channel stalls behind it, until those responses have
       been sent. AR and AW IDs are counted separately. Each address channel
       follows up to 32 IDs with up to 255 requests each, and a request
       beyond either limit waits in the same way. The request stage holds up
       to two such requests before the channel stalls
   * - R beats
     - Beats of one burst in order, bursts of one ID in AR order. Beats of
       different IDs can interleave at any beat boundary. The engine never
       holds a burst open to keep its beats together
   * - B responses
     - In AW order per ID, across both paths. B responses of different IDs
       are in no fixed order, so a write that waits holds back only the B
       responses of later writes of its own ID
   * - A page under initialization
     - Accesses accepted before the ``PAGE_INIT`` command was pushed are
       overwritten by the clearing, because the command first waits until
       every protected request accepted before it started has completed, as
       an invalidation does. Accesses accepted after the command
       completed see the cleared page. Every other access to the page takes
       effect either before or after the clearing, each line as a whole. An
       access that comes after it waits while the command runs. In the
       default build the command waits for a sweep of its page, and
       ``PAGE_INIT_FIRST`` also for a sweep of any page of its group of eight,
       before the page gets its new major
   * - A page under a re-encryption sweep
     - Not observable apart from latency. Reads return the last written data
       and writes are kept
   * - A key ID under retirement
     - Requests accepted before ``KEY_RETIRE`` completed either complete
       normally or fail with type 8. Requests accepted after it completed
       fail with type 8 until a new key is loaded into the slot
   * - A key slot being loaded
     - ``KEY_VALID`` is set in the cycle in which ``KEY_STATUS.BUSY`` returns
       to 0. Each line operation tests its key ID at its policy check, which
       comes after its acceptance and after any walk of its page entry. It
       fails with type 8 if the check comes before ``KEY_VALID`` is set, and
       uses the new key otherwise. Requests accepted once ``BUSY`` has
       returned to 0 therefore use the new key, and the lines of a burst
       accepted before or while the load runs can differ
   * - A key ID being contained
     - Requests whose policy check follows the containment fail fast. Requests
       already past it complete normally
   * - Disabling
     - Requests accepted before the cleared ``CTRL.ENABLE`` reaches the
       decode (see `Register access`_) complete normally. Protected requests
       accepted after it are refused
   * - A table line written while a walk reads it
     - The walk sees the old or the new line, whole
   * - Commands and user traffic
     - Commands run one at a time in push order. A request accepted after
       ``TABLE_WRITE`` completed uses the new entry, and one accepted while it
       runs uses the old or the new entry. ``INVALIDATE_PAGES`` and
       ``INVALIDATE_POLICIES`` complete only when every protected request
       accepted before they were pushed has completed, so they serve as
       barriers
   * - A write that failed or was dropped
     - Has no effect, except that after a memory error on the data write
       (type 5) the line holds unknown data. Its next read on a counter or
       write-once page then returns the new data or fails its check
   * - Error log full
     - New events are dropped and counted in ``ERR_OVERFLOW``. Nothing stalls

Bypass traffic to one address from different IDs is ordered as the memory
controller orders it.

Progress
~~~~~~~~

Every request accepted on ``s_axi`` and every command completes, as long as
memory answers every ``m_axi`` request, with any response, and the initiators
take their R beats and B responses. The engine has no time-out on ``m_axi``.
A request that memory never answers holds up every request that depends on
it. An R beat or B that an initiator does not take holds up the responses
behind it, and an ``s_axi`` R channel that stays stalled stops, once the
engine's response queues are full, every read on ``m_axi`` as well.

No bound in cycles is given for a protected request outside the conditions of
`Performance targets`_. A line operation can wait behind other operations for
a walk slot, a metadata fetch, a way of its set in the metadata cache, a
metadata write-back slot or a sweep context. Each of these waits ends, and
the unit contracts bound most of them by the number of turns granted to
other operations (Unit interfaces, section ang_mcache, Held lines). Each turn
lasts until memory has answered work already in flight, so the time depends
on the memory latency and on the traffic, mainly on how many lines share a
set of the metadata cache and on how fast memory takes metadata write-backs.

Registers
---------

Register access
~~~~~~~~~~~~~~~

All registers are 32 bits wide at word offsets. Byte lanes with
``apb_pstrb_i`` low are not written, and an action bit takes effect only if
its byte lane is strobed. An action register (``KEY_CTRL``, ``IKEY_CTRL``,
``CMD_PUSH``, ``CMD_POP``, ``ERR_POP``) acts on the written value, with
unstrobed lanes taken as zero. A write takes effect in the cycle after its
access phase. The address decode and the units see ``CTRL``, the range and
base registers and ``MDCAP`` one cycle later, so an ``s_axi`` request
accepted in the first cycle after the access phase is still decoded under the
old values. Reserved fields read zero and ignore writes. An access to an
offset not listed below completes with ``apb_pslverr_o`` set, reads zero and
changes nothing. The only other access that sets ``apb_pslverr_o`` is a push
to a full command queue.

.. list-table::
   :header-rows: 1
   :widths: 14 72

   * - Access
     - Meaning
   * - RW
     - Read and write
   * - RO
     - Read only, writes ignored
   * - WO
     - Write only, reads return zero
   * - RWL
     - Read and write while ``CTRL.LOCK`` is 0, read only afterwards
   * - W1S
     - Writing 1 sets the bit, writing 0 has no effect, and only reset clears
       it
   * - WC
     - Read only, and any write clears the value to zero, whatever its
       strobes. Events that the
       counter takes in the access phase of the write are kept and counted
       from zero, so a clear that meets an increment loses no event

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 22 10 14 44

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - 0x414E4701
     - Identification
   * - 0x004
     - ``BUILD``
     - RO
     - (build)
     - Features present
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - Enable and lock
   * - 0x00C
     - ``STATUS``
     - RO
     - 0x5
     - Engine status
   * - 0x010
     - ``PBASE_LO``
     - RWL
     - 0
     - Protected base, address bits 31:24 in bits 31:24
   * - 0x014
     - ``PBASE_HI``
     - RWL
     - 0
     - Protected base, address bits 47:32 in bits 15:0
   * - 0x018
     - ``RANGE``
     - RWL
     - 0
     - ``LOG2`` in bits 5:0
   * - 0x020
     - ``MBASE_LO``
     - RWL
     - 0
     - Metadata base, address bits 31:24 in bits 31:24
   * - 0x024
     - ``MBASE_HI``
     - RWL
     - 0
     - Metadata base, address bits 47:32 in bits 15:0
   * - 0x028
     - ``TBASE_LO``
     - RWL
     - 0
     - Table base, address bits 31:12 in bits 31:12
   * - 0x02C
     - ``TBASE_HI``
     - RWL
     - 0
     - Table base, address bits 47:32 in bits 15:0
   * - 0x030
     - ``MDCAP``
     - RW
     - 0x8
     - Metadata bandwidth cap
   * - 0x034
     - ``CTRSRC_LO``
     - RO
     - 0x1
     - Counter source, bits 31:0
   * - 0x038
     - ``CTRSRC_HI``
     - RO
     - 0
     - Counter source, bits 63:32
   * - 0x040 to 0x05C
     - ``KEY_K1_0`` to ``KEY_K1_7``
     - WO
     - 0
     - Staged K1, word ``w`` at ``0x040 + 4w``
   * - 0x060 to 0x07C
     - ``KEY_K2_0`` to ``KEY_K2_7``
     - WO
     - 0
     - Staged K2, word ``w`` at ``0x060 + 4w``
   * - 0x080
     - ``KEY_CTRL``
     - WO
     - 0
     - Key slot load
   * - 0x084
     - ``KEY_STATUS``
     - RO
     - 0
     - Key load status
   * - 0x088
     - ``IKEY_CTRL``
     - WO
     - 0
     - Integrity key load
   * - 0x090 to 0x09C
     - ``IKEY_0`` to ``IKEY_3``
     - WO
     - 0
     - Staged Ki, word ``w`` at ``0x090 + 4w``
   * - 0x0A0
     - ``KEY_VALID_LO``
     - RO
     - 0
     - Valid key slots 31 to 0
   * - 0x0A4
     - ``KEY_VALID_HI``
     - RO
     - 0
     - Valid key slots 63 to 32
   * - 0x0A8
     - ``KEY_SIZE_LO``
     - RO
     - 0
     - Slots 31 to 0 holding a 256-bit key
   * - 0x0AC
     - ``KEY_SIZE_HI``
     - RO
     - 0
     - Slots 63 to 32 holding a 256-bit key
   * - 0x0B0
     - ``CONTAINED_LO``
     - RO
     - 0
     - Contained key IDs 31 to 0
   * - 0x0B4
     - ``CONTAINED_HI``
     - RO
     - 0
     - Contained key IDs 63 to 32
   * - 0x0B8
     - ``RETIRED_LO``
     - RO
     - 0
     - Retired key IDs 31 to 0
   * - 0x0BC
     - ``RETIRED_HI``
     - RO
     - 0
     - Retired key IDs 63 to 32
   * - 0x0C0
     - ``FAILFAST_COUNT``
     - WC
     - 0
     - Fail-fast line operations, bits 15:0, saturating
   * - 0x0C4
     - ``RETRY_COUNT``
     - WC
     - 0
     - Checks, fetches and sweep reads and writes that passed on their
       retry, bits 15:0, saturating
   * - 0x100
     - ``CMD_ADDR_LO``
     - RW
     - 0
     - Command address bits 31:0
   * - 0x104
     - ``CMD_ADDR_HI``
     - RW
     - 0
     - Command address bits 47:32 in bits 15:0
   * - 0x108
     - ``CMD_DATA_LO``
     - RW
     - 0
     - ``TABLE_WRITE`` bytes 0 to 3
   * - 0x10C
     - ``CMD_DATA_HI``
     - RW
     - 0
     - ``TABLE_WRITE`` bytes 4 to 7
   * - 0x110
     - ``CMD_ARG``
     - RW
     - 0
     - Byte mask, key ID and all flag
   * - 0x114
     - ``CMD_PUSH``
     - WO
     - 0
     - Push a command
   * - 0x118
     - ``CMD_STATUS``
     - RO
     - 0
     - Queue status
   * - 0x11C
     - ``CMD_RESULT``
     - RO
     - 0
     - Result of the oldest command
   * - 0x120
     - ``CMD_RDATA_LO``
     - RO
     - 0
     - ``TABLE_READ`` bytes 0 to 3 of the oldest command
   * - 0x124
     - ``CMD_RDATA_HI``
     - RO
     - 0
     - ``TABLE_READ`` bytes 4 to 7 of the oldest command
   * - 0x128
     - ``CMD_POP``
     - WO
     - 0
     - Remove the oldest command's result
   * - 0x180
     - ``ERR_STATUS``
     - RO
     - 0
     - Log fill level
   * - 0x184
     - ``ERR_OVERFLOW``
     - WC
     - 0
     - Events lost to a full log, bits 15:0, saturating
   * - 0x188
     - ``ERR_INFO``
     - RO
     - 0
     - Oldest entry: type, cause, key ID
   * - 0x18C
     - ``ERR_ADDR_LO``
     - RO
     - 0
     - Oldest entry: address bits 31:0
   * - 0x190
     - ``ERR_ADDR_HI``
     - RO
     - 0
     - Oldest entry: address bits 47:32 in bits 15:0
   * - 0x194
     - ``ERR_POP``
     - WO
     - 0
     - Remove the oldest entry
   * - 0x1A0
     - ``IRQ_STATUS``
     - RO
     - 0
     - Interrupt causes
   * - 0x1A4
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Interrupt enables

Multi-word values are little-endian across words: byte ``b`` of a key, of the
command data or of a table doubleword is bits ``8(b & 3) + 7`` to
``8(b & 3)`` of word ``b >> 2``. Software reads ``CTRSRC`` as HI, LO, HI and
repeats if the two HI values differ. In the minimal build ``CTRSRC`` always
reads 1.

Identification and control
~~~~~~~~~~~~~~~~~~~~~~~~~~

``ID`` reads 0x414E4701 in every build.

.. list-table:: ``BUILD``
   :header-rows: 1
   :widths: 12 18 10 60

   * - Bits
     - Field
     - Access
     - Value
   * - 0
     - ``TREE``
     - RO
     - ``EnableTree``
   * - 1
     - ``AES256``
     - RO
     - ``EnableAes256``
   * - 12:8
     - ``SID_WIDTH``
     - RO
     - ``SIdWidth``
   * - 23:16
     - ``MCACHE_KIB``
     - RO
     - ``McacheKiB``, or 0 when ``TREE`` is 0

``BUILD`` has no reset value of its own. It reads the build's parameters from
the first cycle after reset.

.. list-table:: ``CTRL``
   :header-rows: 1
   :widths: 12 14 10 10 54

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0
     - ``ENABLE``
     - RW
     - 0
     - Enables the protected range. A write of 1 is refused, leaving 0, while
       ``LOCK`` is 0, while Ki is not valid or while ``STATUS.KEY_SWEEP`` is 1.
       Writing 0 always takes effect
   * - 1
     - ``LOCK``
     - W1S
     - 0
     - Freezes the range and base registers until reset. A write of 1 is
       refused, leaving 0, while the configuration is not consistent (see
       `Address decode`_). It can be set in the same write as ``ENABLE``

A refused write sets ``STATUS.CFG_ERROR``, and the next write to ``CTRL``
that is not refused clears it. A write counts as refused when any field of it
is refused, and its other fields still take effect. A write with lane 0
unstrobed changes neither ``CTRL`` nor ``CFG_ERROR``.

.. list-table:: ``STATUS``
   :header-rows: 1
   :widths: 12 16 10 10 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0
     - ``KEY_SWEEP``
     - RO
     - 1
     - The key slots are being zeroized after reset
   * - 1
     - ``CFG_ERROR``
     - RO
     - 0
     - The last write to ``CTRL`` was refused
   * - 2
     - ``IDLE``
     - RO
     - 1
     - No request waits in the engine's request stage, and no protected
       request, line operation, walk, sweep, metadata write-back or command
       is in progress

Every request accepted on ``s_axi`` first enters the request stage of its
address channel, which feeds the bypass, protected and refused paths. It is
held there for at least the cycle after its address handshake, and longer
while it waits under the per-ID rule of `Ordering`_, behind an earlier
request of its channel or for room on its path, and ``IDLE`` reads 0
meanwhile. A bypass request or refused burst
that has left the stage no longer counts, so ``IDLE`` can read 1 while it
waits for its W beats, for memory or for its responses to be taken. A
protected request stops counting once its last R beat or its B has left the
engine for the port's output stage, so ``IDLE`` can also read 1 while that
response waits there to be offered or taken. Dirty metadata may still be
cached while ``IDLE`` reads 1.

.. list-table:: ``MDCAP``
   :header-rows: 1
   :widths: 12 14 10 10 54

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 3:0
     - ``SHARE``
     - RW
     - 8
     - Among any 16 consecutive requests on one ``m_axi`` address channel, at
       most ``SHARE`` are metadata or re-encryption requests (tags 2 and 3)
       issued while a bypass or data request (tag 0 or 1) was waiting at the
       memory port. A request held back
       before it is not waiting there, for example by the per-ID order of
       `Ordering`_, by a full tracker pool, behind an older protected read
       in the one ``s_axi`` AR path that feeds both the bypass and the
       protected path, behind an older protected write in the one ``s_axi``
       AW path, or, for a bypass write, until its first W beat is next on
       ``s_axi`` W (see `Bypass`_). The two capped classes use idle slots freely and take
       turns with each other. A value of 0 is taken as 1, so both always
       progress. A re-encryption request held back by the share never holds
       up a data request

``PBASE``, ``MBASE`` and ``TBASE`` store only the address bits listed in the
register map, and the lower bits read zero. ``RANGE.LOG2`` is a 6-bit field
whose legal values are 24 to 36.

Key slots
~~~~~~~~~

.. list-table:: ``KEY_CTRL``
   :header-rows: 1
   :widths: 12 14 10 64

   * - Bits
     - Field
     - Access
     - Description
   * - 5:0
     - ``KEY_ID``
     - WO
     - Target slot
   * - 8
     - ``SIZE``
     - WO
     - 0 AES-128 (words 0 to 3 of K1 and K2 are used), 1 AES-256 (all eight)
   * - 31
     - ``LOAD``
     - WO
     - Writing 1 loads the staged K1 and K2 into the slot

.. list-table:: ``KEY_STATUS``
   :header-rows: 1
   :widths: 12 16 10 62

   * - Bits
     - Field
     - Access
     - Description
   * - 0
     - ``BUSY``
     - RO
     - A key load is in progress
   * - 1
     - ``ERROR``
     - RO
     - The last key load was refused. Cleared by the next accepted load
   * - 8
     - ``IKEY_VALID``
     - RO
     - Ki is loaded and H is ready
   * - 9
     - ``IKEY_BUSY``
     - RO
     - The Ki load is in progress
   * - 10
     - ``IKEY_ERROR``
     - RO
     - A Ki load was refused. Cleared only by reset

A key load is refused if ``BUSY`` is set, if the slot is valid or under
retirement, or if ``SIZE`` is 1 in a build without AES-256. An accepted load
sets the slot's ``KEY_VALID`` bit, sets its ``KEY_SIZE`` bit to ``SIZE`` and
clears its ``RETIRED`` bit within 32 cycles. ``BUSY`` reads 1 from the write
until then. A load written during the reset sweep waits for the sweep to end,
with ``BUSY`` set, and its 32 cycles start there. To change a valid key,
software retires the slot first. A ``KEY_RETIRE`` that starts while a load
into its slot is in progress waits for the load to end and then retires the
loaded key.

``IKEY_CTRL`` bit 31 (``LOAD``) loads Ki from ``IKEY_0`` to ``IKEY_3``. The
load is refused if ``IKEY_VALID`` or ``IKEY_BUSY`` is set. An accepted load
sets ``IKEY_VALID`` within 64 cycles, after H and its powers are computed. Ki
can be loaded once after each reset. A Ki load written during the reset sweep
waits for the sweep to end, with ``IKEY_BUSY`` set, and its 64 cycles start
there.

Every write with ``LOAD`` set, accepted or refused, clears all the staging
words of that key (K1 and K2, or Ki) to zero, so key material does not stay in
the staging registers.

``KEY_VALID``, ``KEY_SIZE``, ``CONTAINED`` and ``RETIRED`` are bit vectors
indexed by key ID. ``KEY_SIZE`` reads 0 for a slot that is not valid. A key ID
is contained after an integrity failure under a policy with ``contain`` set,
and after a failed counter update on a write. Only ``KEY_RETIRE`` and reset
clear containment. ``RETIRED`` is set when ``KEY_RETIRE`` completes and
cleared by the next accepted load into the slot.

Reset leaves every slot zero and not valid. The key RAMs are not reset
directly. Instead a sweep zeroizes one slot per cycle for the first 64
cycles after reset, while ``STATUS.KEY_SWEEP`` reads 1. Meanwhile key loads
wait, no command starts, and ``CTRL.ENABLE`` cannot be set, so every protected
access is refused as disabled. Ki and the staging registers are flops and are
cleared by reset itself.

Command queue
~~~~~~~~~~~~~

.. list-table:: ``CMD_ARG``
   :header-rows: 1
   :widths: 12 14 10 64

   * - Bits
     - Field
     - Access
     - Description
   * - 7:0
     - ``MASK``
     - RW
     - ``TABLE_WRITE`` byte mask, bit ``b`` writes byte ``b``
   * - 13:8
     - ``KEY_ID``
     - RW
     - Key ID of ``INVALIDATE_POLICIES`` and ``KEY_RETIRE``
   * - 16
     - ``ALL``
     - RW
     - ``INVALIDATE_PAGES`` and ``INVALIDATE_POLICIES`` act on every entry

.. list-table:: ``CMD_PUSH``
   :header-rows: 1
   :widths: 12 14 10 64

   * - Bits
     - Field
     - Access
     - Description
   * - 3:0
     - ``OPCODE``
     - WO
     - Pushes a command with this opcode. ``CMD_ADDR``, ``CMD_DATA`` and
       ``CMD_ARG`` are copied into the queue in the same cycle. Every write
       pushes, so a write with lane 0 unstrobed pushes opcode 0

.. list-table:: ``CMD_STATUS``
   :header-rows: 1
   :widths: 12 14 10 64

   * - Bits
     - Field
     - Access
     - Description
   * - 3:0
     - ``COUNT``
     - RO
     - Commands pushed and not yet popped, 0 to 8
   * - 8
     - ``BUSY``
     - RO
     - At least one pushed command has not completed
   * - 9
     - ``DONE``
     - RO
     - The oldest command has completed and its result can be read

.. list-table:: ``CMD_RESULT``
   :header-rows: 1
   :widths: 12 14 10 64

   * - Bits
     - Field
     - Access
     - Description
   * - 3:0
     - ``OPCODE``
     - RO
     - Opcode of the oldest command, 0 while the queue is empty
   * - 11:8
     - ``CODE``
     - RO
     - Result code while ``CMD_STATUS.DONE`` is 1, otherwise 0

``CMD_POP`` bit 0 removes the oldest command once it has completed, and is
ignored otherwise. A command holds its queue entry from its push until it is
popped, so eight commands can be pushed before a result has to be read. A push
while ``COUNT`` is 8 sets ``apb_pslverr_o`` and is dropped.

Error log registers
~~~~~~~~~~~~~~~~~~~

.. list-table:: ``ERR_STATUS``
   :header-rows: 1
   :widths: 12 14 10 64

   * - Bits
     - Field
     - Access
     - Description
   * - 4:0
     - ``COUNT``
     - RO
     - Entries in the log, 0 to 16

.. list-table:: ``ERR_INFO``
   :header-rows: 1
   :widths: 12 16 10 62

   * - Bits
     - Field
     - Access
     - Description
   * - 3:0
     - ``TYPE``
     - RO
     - Error type, see `Errors`_
   * - 4
     - ``CAUSE``
     - RO
     - 0 read, 1 write
   * - 13:8
     - ``KEY_ID``
     - RO
     - Key ID of the line while ``KEY_VALID`` is 1, otherwise 0
   * - 15
     - ``KEY_VALID``
     - RO
     - The entry carries a key ID
   * - 31
     - ``VALID``
     - RO
     - The log is not empty and this register shows its oldest entry

``ERR_ADDR`` is the 64-byte-aligned address of the line that failed: the user
line for every event on a line operation, the swept or command line for an
internal one, and the metadata line for type 6. ``KEY_VALID`` is 0 for type
6, for a type 13 whose page-table line failed, and for events on table lines.
``CAUSE`` is 1 for type 6, because a write-back is a write.
``ERR_POP`` bit 0 removes the oldest entry. All fields read zero while the log
is empty.

Interrupt
~~~~~~~~~

.. list-table:: ``IRQ_STATUS`` and ``IRQ_ENABLE``
   :header-rows: 1
   :widths: 12 14 74

   * - Bits
     - Field
     - Cause
   * - 0
     - ``ERR``
     - The error log is not empty
   * - 1
     - ``CMD``
     - ``CMD_STATUS.DONE`` is 1

``IRQ_STATUS`` is read only and follows its causes. ``irq_o`` is the OR of
``IRQ_STATUS & IRQ_ENABLE``, registered, so it follows a change of either
register one cycle later. It stays asserted until software pops the entries
or results that cause it, or clears the enable.

Commands
--------

Software writes the arguments, then writes the opcode to ``CMD_PUSH``. The
command engine runs commands one at a time in push order. A failed command
does not stop the ones behind it. A command completes when its effect is
complete, and an invalidation completes when, in addition, every protected
request accepted before it was pushed has completed. Commands run whether or
not the engine is enabled.

.. list-table::
   :header-rows: 1
   :widths: 6 22 18 54

   * - Op
     - Name
     - Arguments
     - Effect and completion
   * - 1
     - ``PAGE_INIT_FIRST``
     - ``CMD_ADDR`` in the page
     - As ``PAGE_INIT_NEXT``, except that the page's level-1 node is written
       fresh without being read, with its other seven counters zero. The
       other seven pages under that node become uninitialized and their
       cached copies are dropped. Use it for the first page initialized in
       an aligned 32 KiB group
   * - 2
     - ``PAGE_INIT_NEXT``
     - ``CMD_ADDR`` in the page
     - Walks the page entry, gives the page a new major with cleared minors
       (reading and verifying its level-1 node to do so), and writes every
       line of the page with zeros under the page's mode. In the minimal build
       both opcodes do the same and also clear the page's written flags. The
       walk is made once, for the page's first line, and if it fails or the
       policy refuses, no line is written. Completes when every line's
       ``m_axi`` B has returned
   * - 3
     - ``TABLE_READ``
     - ``CMD_ADDR``
     - Reads the aligned doubleword at ``CMD_ADDR & ~7`` of the table region
       and checks its line. The bytes appear in ``CMD_RDATA`` once this entry
       is the oldest and has completed. ``CMD_RDATA`` reads zero if the read
       failed, and for every other command
   * - 4
     - ``TABLE_WRITE``
     - ``CMD_ADDR``, ``CMD_DATA``, ``MASK``
     - Reads and checks the table line, replaces the doubleword's bytes
       selected by ``MASK``, and writes the line with a new tag. The cached
       copy of the line is dropped. Completes when the line's ``m_axi`` B has
       returned
   * - 5
     - ``INVALIDATE_PAGES``
     - ``ALL`` or ``CMD_ADDR``
     - Drops every page-cache entry, or the one holding the table line for
       ``CMD_ADDR``
   * - 6
     - ``INVALIDATE_POLICIES``
     - ``ALL`` or ``KEY_ID``
     - Drops every policy-cache entry, or the one for ``KEY_ID``
   * - 7
     - ``KEY_RETIRE``
     - ``KEY_ID``
     - Clears ``KEY_VALID`` so that new requests under the key ID fail with
       type 8, waits until every request and sweep under it has drained,
       zeroizes the slot, clears ``CONTAINED`` and sets ``RETIRED``.
       Completes when the slot is zero

Initialization applies the page's mode and key ID from the page table and
needs the same policy as a write to the page. On a page of the table region it
applies the table-line protection instead and needs no policy. A retired key
leaves its data in memory. A page must be initialized again before it is used
under a newly loaded key in the same slot, because counter-mode tags do not
depend on K1 and old lines would pass their checks and decrypt to garbage.

Opcodes 0 and 8 to 15 complete at once with ``BAD_ARG``.

.. list-table:: Result codes
   :header-rows: 1
   :widths: 8 16 76

   * - Code
     - Name
     - Meaning
   * - 0
     - ``OK``
     - The command completed its effect
   * - 1
     - ``NOT_READY``
     - ``PAGE_INIT`` or ``TABLE_*`` while ``CTRL.LOCK`` is 0 or Ki is not
       valid
   * - 2
     - ``BAD_ARG``
     - Unknown opcode, a ``PAGE_INIT`` address outside the protected range,
       an ``INVALIDATE_PAGES`` address outside the protected range while
       ``ALL`` is 0, a ``TABLE_*`` address outside the page and policy
       tables, or a ``TABLE_WRITE`` with a zero mask
   * - 3
     - ``REFUSED``
     - The page entry or its policy refuses the initialization for one of
       the reasons of types 7, 8, 10, 11 or 14
   * - 4
     - ``INTEGRITY``
     - A table line, counter block or node failed its check after the retry,
       or the walk of the page's entry failed for any reason (type 13)
   * - 5
     - ``MEMORY``
     - A memory error response on the command's own line or on tree
       metadata, after the retries that apply
   * - 6
     - ``UNINIT``
     - ``TABLE_READ`` or ``TABLE_WRITE`` on a table page that is not
       initialized (default build)

``NOT_READY`` is checked before ``BAD_ARG``. The code follows the error type
of the command's first failure: types 1, 2 and 13 give ``INTEGRITY``, except
that a memory error response on the command's own table line gives
``MEMORY``, logged as type 13. Types 3 to 6 give ``MEMORY``, 7 to 11 and 14
give ``REFUSED``, and 12 gives ``UNINIT``.

An ``INTEGRITY`` or ``MEMORY`` result is also logged, with the type a user
access would get (13 for a table line, 2 or 4 for tree metadata, 5 for a line
write), the command's line, and the cause write for ``PAGE_INIT`` and
``TABLE_WRITE`` and read for ``TABLE_READ``. For ``PAGE_INIT`` this is the
page's first line, except that each failed line write is logged at its own
line as type 5, one entry each. Other results are not logged. A
failed command never contains a key ID.

Bring-up
~~~~~~~~

Software brings the engine up in this order.

1. Wait until ``STATUS.KEY_SWEEP`` is 0.
2. Write ``PBASE``, ``RANGE``, ``MBASE`` and ``TBASE``, set ``CTRL.LOCK`` and
   check that ``STATUS.CFG_ERROR`` is 0.
3. Write ``IKEY_0`` to ``IKEY_3``, set ``IKEY_CTRL.LOAD`` and wait for
   ``KEY_STATUS.IKEY_VALID``.
4. For each key ID in use, write K1 and K2, write ``KEY_CTRL`` with the key
   ID, size and ``LOAD``, wait until ``KEY_STATUS.BUSY`` is 0 and check
   ``KEY_STATUS.ERROR``.
5. Initialize every page of the table region (``(P >> 24) + 1`` pages from
   ``TBASE``), with ``PAGE_INIT_FIRST`` for the first page in each aligned
   32 KiB group and ``PAGE_INIT_NEXT`` for the others.
6. Write the policy entries and page entries with ``TABLE_WRITE``.
7. Initialize every counter-mode and write-once page before its first use.
   XTS and bypass-mode pages need no initialization.
8. Set ``CTRL.ENABLE``.

To change a page entry or policy while the engine runs, software issues
``TABLE_WRITE`` and then ``INVALIDATE_PAGES`` or ``INVALIDATE_POLICIES`` for
it. Once the invalidation completes, no request that used the old value is
still in progress. A page whose mode or key ID changes is initialized again.

Errors
------

Every failed line operation is answered with a zero-data SLVERR, or on a
write with a SLVERR B for its burst, and most are logged. The error type
decides the rest.

.. list-table::
   :header-rows: 1
   :widths: 6 24 10 10 10 40

   * - Type
     - Event
     - Logged
     - Poison
     - Contain
     - Handling
   * - 1
     - Data MAC mismatch
     - yes
     - 1
     - read: policy, write: policy
     - The line is read again once, data line and MAC line both fetched
       from memory. The error stands if the retry fails too
   * - 2
     - Counter-block or tree-node mismatch
     - yes
     - 1
     - read: policy, write: always
     - The failing metadata line is fetched again once
   * - 3
     - Memory error on a data read
     - yes
     - 1
     - no
     - Not retried, apart from a sweep's read (see `Counters and
       re-encryption`_)
   * - 4
     - Memory error on a metadata read
     - yes
     - 1
     - read: policy, write: always
     - Retried once, then every line operation that depends on the fetch
       fails as an integrity failure
   * - 5
     - Memory error on a data write
     - yes
     - (none)
     - no
     - Not retried, apart from a sweep's write (see `Counters and
       re-encryption`_). The B of the burst is SLVERR. In the minimal build
       this also covers the MAC-line write of a write-once or table line
   * - 6
     - Memory error on a metadata write-back
     - yes
     - (none)
     - no
     - Retried once, see `Failed write-backs`_
   * - 7
     - Access under a contained key ID
     - once
     - 1
     - (already)
     - Fail fast, counted in ``FAILFAST_COUNT``
   * - 8
     - Access under a retired or not valid key ID
     - once
     - 1
     - no
     - Fail fast, counted in ``FAILFAST_COUNT``. Bypass-mode pages need no key
       and never get this type
   * - 9
     - Second write to a write-once line
     - yes
     - (none)
     - no
     - The line is unchanged
   * - 10
     - Mode not permitted
     - yes
     - 0
     - no
     - Mode bit clear in the policy, or a mode the build refuses
   * - 11
     - Policy disabled
     - yes
     - 0
     - no
     -
   * - 12
     - Uninitialized page
     - yes
     - 0
     - no
     - Counter-mode or write-once page with major 0 (default build)
   * - 13
     - Table walk failure
     - yes
     - 1
     - no
     - A page-table or policy line failed its check or its memory read, or
       lies in an uninitialized table page
   * - 14
     - Key size not allowed
     - yes
     - 0
     - no
     - ``key256`` set and the slot holds a 128-bit key

"Poison" is the ``RUSER[0]`` value of a failed read's beats. In the contain
column, "policy" means that the ``contain`` bit of the key ID's policy
decides, and "write" covers every stage of a write operation, including the
read of a read-modify-write and every line of a sweep.

When several refusals apply to one line operation, the first in this order is
reported: 13, 11, 10, 7, 8, 14, 12, 9. Integrity and memory errors can only
follow once all of these have passed. Types 12 and 9 depend on the page's
counter block, so in the default build they are decided only after that block
and its path have been verified. A counter block or node that fails its check
or its fetch gives type 2 or 4 instead, and a write is then dropped.

Responses
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 44 18 18 20

   * - Outcome
     - Response
     - ``RUSER[0]``
     - Logged
   * - Protected line passed every check
     - OKAY
     - 0
     - no
   * - Bypass request
     - from memory
     - 0
     - no
   * - Burst breaking an AXI4 rule (see `Refused bursts`_)
     - DECERR
     - 0
     - no
   * - Access to the table or metadata region
     - SLVERR
     - 0
     - no
   * - Access to the protected range while disabled
     - SLVERR
     - 0
     - no
   * - Line operation that failed with a type other than 6
     - SLVERR
     - as in the type table
     - as in the type table

Write responses carry no poison. A failed or refused write changes neither
memory nor counters, except for type 5, where the write has been sent.

Failure actions and fail fast
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An integrity failure on a read (types 1, 2 and 4) contains the key ID if its
policy has ``contain`` set, and otherwise leaves it running. A write whose
counter update fails (types 2 and 4) is dropped and always contains the key
ID, because the tree state behind it can no longer be trusted. A data MAC
mismatch in the read of a read-modify-write or of a sweep (type 1) follows
the policy, for a sweep the ``contain`` bit copied from its overflowing write.
Containment applies to the policy checks that follow the failure. Sweep lines
make none, so a sweep is never stopped by containment.

An access under a contained key ID fails fast (type 7), as does an access that
needs a key under a key ID that is retired or was never loaded (type 8). Fail
fast reads return poisoned zero data, fail fast writes are dropped, and no
check or cryptography is done. Every fail fast line operation advances
``FAILFAST_COUNT``. Only the first one under a key ID is logged, and an
event lost to a full log counts as logged. The key ID logs a fail-fast event
again only after it has become contained or a ``KEY_RETIRE`` of it has
completed. A key load does not reset this, so a key ID that failed fast
before its first load logs no type 8 while a later retirement of it runs.

Retries
~~~~~~~

A line whose MAC check fails is read once more on a reserved retry path while
its line lock is held, so no other write to the line can come between. The
retry fetches the data line and its MAC line from memory again. A MAC that a
write has updated since the MAC line was cached is kept, and the other MACs
of the line are replaced by the fetched ones. A counter block or node that
fails its check is fetched again once, and so is a metadata line whose read
got an error response, and so are a sweep's data read and data write. A
check, fetch, read or write that passes on its retry is not logged and
advances ``RETRY_COUNT``.

Failed write-backs
~~~~~~~~~~~~~~~~~~

A metadata write-back that gets an error B is issued once more. A write-back
that passes on its second issue is not counted in ``RETRY_COUNT``. If that fails
too, type 6 is logged with the metadata line's address and no key ID. The line
then moves to a four-entry failed-write-back buffer on chip, in which MAC
lines can take at most two entries, so that two always remain for counter
blocks and nodes. From there it
still serves every lookup, so data under it stays readable, and it is
handled as a clean line whose parent already holds the right counter for it.
A line in the buffer that has to change moves back into the cache. A MAC
line in the buffer is also written to memory again, with the same byte mask,
and leaves the buffer when that write gets OKAY. At most one such line is
being written again at a time. It is written beside the engine's other
MAC-line write-backs and does not wait for them to stop, and the two
buffered MAC lines take turns. A failed retry is issued once more, is not logged, and is
followed by no further retry of a buffered MAC line for 1,023 cycles. A
later write-back of the same line is issued only after memory has answered
the retry. When the
buffer has no entry for the line (four lines held, or two MAC lines held for
a MAC line), the line is dropped. Its stale copy in memory then fails its
next check after the retry (type 1 for a MAC line, type 2 for a counter block
or node), and the data under it stays unreadable until it is initialized
again. Counter blocks, MAC lines and level-1 nodes are recovered by page
initialization (``PAGE_INIT_FIRST`` for a level-1 node). A dropped node above
level 1 cannot be recovered before reset, because initialization has to
verify it.

Error log
~~~~~~~~~

The log holds 16 entries in the order the engine detects the events, and it
takes at most one event a cycle. Each logged failure of a line operation
takes one entry. The order of events detected in the same cycle is free, and
so is that of events detected by different units a few cycles apart, because
they meet on their way to the log. When the log is full, new events are
dropped and counted in ``ERR_OVERFLOW``. An event that reaches a full log in
the access phase of an ``ERR_POP`` is dropped as well, because the entry
that the pop frees takes events from the next cycle. The engine never waits
for the log.

Reset
-----

The block has one clock and one reset, so a reset always resets all of it,
and there is no partial reset. While ``rst_ni`` is low no port is ready:
``s_axi_awready_o``, ``s_axi_wready_o``, ``s_axi_arready_o``,
``m_axi_bready_o``, ``m_axi_rready_o`` and ``apb_pready_o`` are low, and every
valid output and ``irq_o`` are low.

After reset the engine is disabled and unlocked, every register holds its
reset value, keys and root counters are zero, the counter source is 1, and
every cache, tracker, queue and the error log are empty. Transactions
outstanding on either AXI port when reset is asserted are lost, and so is an
APB access in progress, so the fabric, the memory controller and the APB
bridge must be reset with the engine. A line whose write was outstanding then
holds unknown data. AXI requests are accepted from the first cycle after
reset. Because ``RANGE.LOG2`` resets to 0, no protected range, table region or
metadata region is decoded then, and every request is forwarded as bypass
until software has written a legal range. An APB access phase in that cycle
completes normally. The key slots become usable after the 64-cycle sweep
described under `Key slots`_.

The memory controller must never return an R beat or a B after reset for a
request that was issued before it. The engine does not filter such
responses. It takes R beats and B responses from the first cycle after reset,
and a late one is taken as the response of whatever request holds its ID at
that time, or of none. After a late response the responses on ``s_axi``,
the data and the state of the engine are undefined until the next reset.

Reset clears nothing in memory, but the keys, the root counters and
any dirty metadata in the metadata cache are lost. In the default build every
counter-mode and write-once page then reads as uninitialized (type 12) and
every table walk fails (type 13) until the pages are initialized again, so
software repeats the whole bring-up. XTS and bypass-mode pages keep their
data, which XTS pages decrypt correctly once the same keys are loaded again.
In the minimal build the MAC lines and written flags stay valid under the same
Ki.

Performance targets
-------------------

The following figures are the customer's targets from the Angrboda-IME
requirements, not results. They are measured at the top level with a memory
model that has a fixed 60-cycle latency from the address handshake to the
first R beat, or from the later of the AW and last W handshakes to B, accepts one request per cycle on each channel, returns
one beat per cycle and never applies backpressure. ``s_axi`` R and B are never
held either. Streams use full-line INCR bursts of size 6, after the page and
policy caches are warm.

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Measurement
     - Target
     - Conditions
   * - XTS reads, ``s_axi`` R beats per cycle
     - at least 0.95
     - Read-only stream
   * - XTS reads of one line, ``s_axi`` R beats per cycle
     - at least 0.95
     - One-beat full-line reads of a single line from several initiators
   * - XTS writes, ``s_axi`` W beats per cycle
     - at least 0.95
     - Write-only stream
   * - Counter-mode page streams, user beats (R plus W) per cycle
     - at least 0.60
     - Sequential pages, two reads per write, warm metadata cache
   * - First R beat over memory latency, XTS, AES-128
     - at most 14 cycles
     - Idle engine
   * - First R beat over memory latency, XTS, AES-256
     - at most 18 cycles
     - Idle engine
   * - First R beat over memory latency, counter mode
     - at most 8 cycles
     - Counter block and MAC line cached

The latency over memory is the number of cycles from the ``s_axi`` AR
handshake to the first ``s_axi`` R beat, less the memory model's latency.
Write-once lines and table lines take two blocks on the engine's single pad
lane, so they run at up to half a line per cycle. No target depends on them,
and their throughput is reported against that figure.

The sizes that tests drive to full are these: 64 read and 32 write line
operations in flight, 96 read lines outstanding at ``s_axi``, 16 metadata
fetches, four table walks, two sweeps, eight commands and 16 log entries.

Later features
--------------

The following features are planned for later hardware and are not part of this
specification: early data release with deferred poison, online re-keying of a
region to a new key ID, MACs carried in the DRAM ECC sideband bits, two
interleaved subchannels per instance, and page export and import under a
transport key for live migration.
