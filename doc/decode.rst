Address decode
==============

Each host has its own forward decoder, ``pd_dec``, which turns a host line
address into a device physical address (DPA) through the four decoders of that
host. One shared ``pd_dec_rev`` runs the same arithmetic backwards and gives the
host line address of a DPA line for snoops. Both follow the rules of the
interface specification (Address decode). This section describes how the
arithmetic is built.

Active settings
---------------

``pd_rcfg`` writes the active settings at commit, one ``PD_DCFG_W`` (80-bit)
word per decoder, while the host is held and its decode and map stages are
empty. Both limits are computed at commit so that the decoders compare and
never add in their select stage.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [0]
     - EN
     - decoder enabled
   * - [3:1]
     - WAYS
     - ways code (``PD_WAYS_*``): 1, 2, 4, 8, 3, 6, 12 for codes 0 to 6
   * - [6:4]
     - GRAN
     - granularity ``G = 256 << GRAN`` bytes
   * - [10:7]
     - POS
     - position ``P``
   * - [34:11]
     - BASE
     - ``B``, host address bits [51:28]
   * - [58:35]
     - LIMIT
     - low 24 bits of ``B + S * W`` in 256 MB units
   * - [68:59]
     - DBASE
     - ``D``, DPA bits [37:28]
   * - [79:69]
     - DLIMIT
     - ``D + S`` in 256 MB units, at most 1,024

A decoder that ends exactly at the top of the host address space has
``B + S * W = 2^24``, which does not fit the field. Its LIMIT is then zero, and
the decoder reads a LIMIT of zero as ``2^24``. No other setting can give zero,
because ``S`` and ``W`` are at least one.

Because a commit refuses a decoder whose DPA range exceeds the pool, ``S`` is at
most 1,024. The host offset ``A - B`` is then below ``12 * 2^38`` bytes and the
chunk number ``n`` is below ``2^34``. The DPA offset ``(n div W) * G`` is below
``2^38`` bytes, so the quotient fits 30 bits. The datapath widths rest on these
bounds.

Forward path
------------

A request enters from the ``hin_req_*`` group and leaves on ``dec_*`` exactly
five cycles later (``PD_DEC_LAT``) whatever the setting. The pipeline has no
stall and advances every cycle. Write ``W = M * 2^k`` with ``M`` equal to 1 or
3. Then ``n div W = (n >> k) div M``, and ``n mod W`` is ``(n >> k) mod M``
shifted left by ``k`` with the low ``k`` bits of ``n`` below it.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - s1
     - Each decoder subtracts BASE from address bits [51:28] and compares the
       same bits with LIMIT. The borrow of the subtraction is the lower bound.
       The hit, the offset above the 256 MB unit (14 bits) and the fields of
       the hitting decoder are selected one-hot.
   * - s2
     - The line offset (36 bits) is shifted right by ``log2(G) - 6 + k`` to
       give ``n >> k`` (34 bits). The low ``k`` bits of ``n`` and the line
       offset within the chunk are kept.
   * - s3
     - The upper nine radix-4 digits of ``n >> k`` are divided by three. For
       ``M = 1`` the value passes unchanged and the remainder is zero.
   * - s4
     - The lower eight digits are divided, starting from the s3 remainder.
   * - s5
     - The way index ``(r << k) | n[k-1:0]`` is compared with POS. The DPA line
       is ``DBASE`` added to bits [37:28] of ``q * G + (A mod G)``, and
       bits [27:6] pass unchanged because ``D`` is 256 MB aligned.

``dec_err`` is set when no enabled decoder covers the address or the way index
differs from POS. A request that arrives with ``hin_req_perr`` set leaves with
``dec_err`` clear, because its completion status is decided later. Its DPA is
still formed. ``dec_idx``, ``dec_op``, ``dec_slot`` and ``dec_perr`` are carried
unchanged. ``dec_busy`` is the OR of the five stage valid bits.

Divide by three
~~~~~~~~~~~~~~~

The divider is a chain of radix-4 cells (``pd_dec_div3``). Each cell takes the
running remainder ``r`` (0 to 2) and the next two dividend bits ``b`` and gives
the quotient digit ``(4r + b) div 3`` and the new remainder
``(4r + b) mod 3``. The partial value ``4r + b`` never exceeds 11, so each cell
is a four-input lookup. Seventeen cells cover 34 bits, nine in s3 and eight in
s4, and only the two-bit remainder ripples through a stage.

Reverse path
------------

``pd_dec_rev`` takes ``sf_xlt_host`` and ``sf_xlt_dpa_line`` and answers three
cycles later on ``dec_xlt_*``. ``dec_xlt_hit`` is clear when no enabled decoder
of that host holds the DPA in ``[D, D + S * 256 MB)``, and ``dec_xlt_line`` is
then meaningless. The host line address is
``(B + (c * W + P) * G + (DPA mod G)) >> 6`` with ``c = (DPA - D) div G``.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - s1
     - The host's four settings are selected. Each decoder subtracts DBASE from
       DPA bits [37:28] and compares them with DLIMIT, and the hitting decoder
       is selected one-hot.
   * - s2
     - ``c`` is the DPA line offset shifted right by ``log2(G) - 6``. One
       three-input sum forms ``M * c + (P >> k)``, as ``c + 2c + (P >> k)``
       for ``M = 3`` and as ``c`` alone for ``M = 1``.
   * - s3
     - The sum is shifted left by ``k`` with ``P mod 2^k`` placed below it,
       which gives ``c * W + P``. The result is shifted left by
       ``log2(G) - 6``, the line offset within the chunk is placed below it,
       and BASE is added to bits [51:28].

Example
-------

With the 3-way setting of the interface specification (``B = 0``,
``G = 256``, ``P = 1``, ``D = 0``), host address 0x400 is line 0x10. Stage s2
gives ``n = 4`` and ``k = 0``. The divider gives ``q = 1`` and ``r = 1``, which
matches POS, and s5 forms DPA line 0x4 (DPA 0x100). In reverse, DPA line 0x4
gives ``c = 1``, then ``3 * 1 + (1 >> 0) = 4`` in s2, and s3 forms
``n = 4`` and host line 0x10.

Verification
------------

Two unit testbenches check the RTL against a model written from the interface
specification in SystemVerilog, which applies the decode rules with 64-bit
division and modulo. The testbench packs the active settings the way a commit
does and changes them only while the pipeline is empty. Both tests also check
the specification's 3-way example against literal values. A checker bound to
each unit asserts the latency and the pass-through fields, and in ``pd_dec``
that the quotient times three plus the remainder equals the dividend.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Command
   * - ``tb_pd_dec``
     - Every ways, granularity and position with both sides of the first and
       last chunk boundaries of the range, the addresses just outside it,
       whole-pool decoders at the bottom and top of the host space (chunk
       numbers above ``2^33``), 200 random four-decoder settings,
       protocol-error requests, idle cycles, and a reset with requests in
       flight followed by a request in the first cycle after it
     - ``make unit-pd_dec``
   * - ``tb_pd_dec_rev``
     - The same settings on all four hosts at once, DPAs at chunk boundaries,
       just outside each range and anywhere in the pool, and the same reset
       case. Each model hit is also decoded forward by the model, which must
       return the same DPA.
     - ``make unit-pd_dec_rev``

Each test counts one check per request and fails when a stimulus class was not
reached (a decode, a chunk-edge decode and a wrong position for every ways and
granularity pair, a miss, and decodes in the top 256 MB of the host space).
The test command runs both on seed 1. Both were also run on the present tree
by their make targets with ``SEED`` 1, 2, 3, 17 and 12345 and passed every
check (45,233 to 45,244 checks for ``tb_pd_dec`` and 47,594 to 47,788 for
``tb_pd_dec_rev``).
``pd_dec`` and ``pd_dec_rev`` each have a layout of their own (see Physical
implementation).
