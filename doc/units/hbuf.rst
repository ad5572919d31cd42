Buffers
=======

``sq_hbuf`` holds the channel slots, the filter ping-pong and the sample buffer. Every word is
512 bits. The array reads through fixed-latency ports that always succeed, and the DMA writes
through a small landing queue per manager that fills the banks in the cycles the array leaves
them free. The channel slots and the sample buffer are banks of 64 words, each built from two
64 x 256 instances of the one-port RAM wrapper ``sq_ram_sp`` side by side, so a DMA write and an
array read can share a cycle only when they use different banks. The filter store has its own
write port.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Content
   * - ``sq_hbuf``
     - Landing queues, bank use of the array reads, the turns of the queue heads, the banks and
       the filter store with its output register.
   * - ``sq_hbuf_land``
     - Landing queue of one manager.
   * - ``sq_hbuf_select``
     - Enable, write enable, row and write data of every bank of one buffer, from the array
       reads, the banks they use (formed once in ``sq_hbuf``) and the two queue heads. One
       instance for the channel slots and one for the sample buffer.
   * - ``sq_hbuf_bank``
     - One bank of 64 words.
   * - ``sq_hbuf_read``
     - One read port: the search of the landing queues, the bank selection of the read data and
       the output register. One instance for the channel port and one for each sample port.

The read ports and bank selects are separate modules so that every part of the unit can be laid
out on its own (implementation chapter, Layout).

Organization
------------

.. list-table::
   :header-rows: 1
   :widths: 20 14 30 18 18

   * - Buffer
     - Words
     - Banks
     - Wrapper instances
     - Macros
   * - channel slots
     - 16 x 64
     - one per slot
     - 32 ``sq_ram_sp`` 64 x 256
     - 32 ``fakeram7_64x256``
   * - sample buffer
     - 768
     - 12
     - 24 ``sq_ram_sp`` 64 x 256
     - 24 ``fakeram7_64x256``
   * - filter ping-pong
     - 2 x 64
     - one copy of both slots per read port
     - 2 ``sq_ram_1r1w`` 128 x 512
     - 16 ``fakeregfile_128x64``

The buffers hold 128 KB, and the second filter copy (8 KB) is the only redundancy. The macro
counts are those of ``make synth`` (implementation chapter).

The channel slots and the sample buffer use one-port macros because their banking already
separates DMA writes from array reads, and one-read one-write register files would need the same
banking for two reads per cycle. The filter store uses register files because the array drains
a filter into one slot while detection reads the other slot, or both slots in a pass that
straddles two groups, and a separate write port lets both happen in any cycle.

Bank mapping
------------

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Buffer
     - Bank
     - Row in the bank
   * - channel slot ``s``, word ``w``
     - ``s``
     - ``w``
   * - sample word ``w``
     - ``((w + (w div 4)) mod 4) + 4 * (w div 256)``
     - ``(w div 4) mod 64``
   * - filter slot ``s``, word ``w``
     - copy 0 for read port 0, copy 1 for read port 1
     - ``64 * s + w``

Channel writes go to a slot that the array does not read, so a channel read never delays them.
Adding bits 3:2 of the sample word to bits 1:0 puts any two words 1, 2 or 4 apart (modulo 768)
in different banks. Detection reads the same plane of two neighbouring subcarriers, which are
``P`` words apart, so its two reads of a cycle never collide. A filter write goes to both copies.

Data layout
-----------

A channel slot holds one group's channel block in memory order. Word ``i`` is beat ``i`` of the
block, so with ``A = 16`` word ``L * p + l`` holds plane ``p``, layer ``l`` and antenna ``a`` in
bits ``32a + 31 : 32a``. With ``A = 8`` word ``l div 2`` holds layer ``l``, antenna ``a`` in bits
``32 * (8 * (l mod 2) + a) + 31`` down to ``32 * (8 * (l mod 2) + a)``.

The sample buffer is a ring of 768 words, allocated per fetch request from ``smp_base``. A fetch
of symbol ``s`` of group ``g`` with ``C = 12 * G_g`` subcarriers fills it as follows.

.. list-table::
   :header-rows: 1
   :widths: 18 27 55

   * - Antennas
     - Words
     - Word content
   * - ``A = 16``
     - ``C * P`` from ``smp_base``
     - Word ``(smp_base + c * P + p) mod 768`` holds subcarrier ``c`` of plane ``p``, antenna
       ``a`` in bits ``32a + 31 : 32a``.
   * - ``A = 8``
     - ``C / 2`` from ``smp_base``
     - Word ``(smp_base + b) mod 768`` holds subcarriers ``2b`` (bits 255:0) and ``2b + 1``
       (bits 511:256), antenna ``a`` of subcarrier ``2b + k`` in bits ``32 * (8k + a) + 31``
       down to ``32 * (8k + a)``.

Each 32-bit element carries I in bits 15:0 and Q in bits 31:16, as in memory.

Read ports
----------

A read requested in cycle ``t`` returns its data in cycle ``t + 2`` (``HBUF_RD_LAT``), and the
data is valid in that cycle only. The array takes every word exactly then, so the output may
change in later cycles without a read of the port (a word served from a landing queue is followed
by the bank's older word, and a sample port follows the other port's read of the same bank).
Reads always succeed.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Port
     - Rule for the array
   * - channel, one per cycle
     - Any slot and word.
   * - sample, two per cycle
     - The two words must be in different banks or be the same word. Words 1, 2 or 4 apart
       always satisfy this.
   * - filter, two per cycle
     - Any words of either slot. A read of the word written in the same cycle returns the old
       content.

An assertion checks the sample rule. A violation returns the port 0 word on both sample ports.
The array may read a filter slot while the last words of its filter are still being written, as
the filter-store gate allows (array chapter, Passes), but never the word that its drain writes in
the same cycle. The top-level testbench binds ``flt_read_not_written`` to ``sq_hbuf`` to check
this. The unit itself allows such reads.

Landing queues
--------------

Each manager has a two-entry landing queue. ``o_dma_wr_ready`` is high while the queue has a
free entry. The head of a queue is written in a cycle in which the array does not read its bank.
When both heads want the same free bank, the queues take turns. A write accepted in cycle ``t``
is visible to every read requested from cycle ``t + 1`` on: a read that finds its word still in
a queue is served from the queue. This is what lets the DMA report a fetch complete as soon as
the last beat is accepted.

Channel landing never waits for the array, because the array only reads slots whose fetch has
completed. Sample landing waits only in cycles in which the array reads the same bank. The DMA
never writes a word twice while the first write is still queued, because a sample word is
rewritten only after the array has consumed it, and an assertion checks this.

Reset
-----

Only the landing queues, the turn flag and the queue-hit flag of each read port are reset. Buffer
contents are undefined after reset, and a read of a word not written since reset returns an
undefined value.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Check
   * - ``smp_read_banks``
     - Sample reads of one cycle use different banks or the same word.
   * - ``landing_unique``
     - No two queued writes to one word.
   * - ``smp_read_range``, ``smp_write_range``
     - Sample words below 768.
   * - ``dma_wr_stable``
     - Landing writes are held while not accepted.
   * - ``control_known``, ``request_known`` (read port)
     - The read enable and the queue-hit flag are known out of reset, and so are the word and bank
       of every read.
   * - ``bank_in_range`` (read port)
     - A read names a bank of its buffer.
   * - ``queue_hit_unique`` (read port)
     - A read finds its word in at most one landing queue entry.
   * - ``queue_word_returned`` (read port)
     - A read served from a landing queue returns the queued word ``HBUF_RD_LAT`` cycles after the
       request.
   * - ``enable_stays_known``, ``access_known`` (``sq_hbuf_bank``)
     - A bank enable stays known once it is known, and every access has a known write enable and
       row. The bank has no reset, so an enable that is unknown before the first reset edge is
       not flagged.
   * - ``read_data_held`` (``sq_hbuf_bank``)
     - The read data of a bank change only after a read, so a write in the cycle after a read
       leaves the word that the read port takes.

An elaboration check of ``sq_hbuf_read`` stops the build when ``HBUF_RD_LAT`` differs from the two
register stages of the port, and one in ``sq_hbuf_bank`` when the macro width does not divide the
512-bit word. ``sq_hbuf`` derives the bank depth of the sample buffer from
``SMP_WORDS`` and its 12 banks, which form segments of four lanes. Its elaboration checks stop the
build unless the bank depth and the lane count are powers of two and the sample address consists of
exactly the segment (``w div 256``), row and lane fields of the bank mapping. They also require the
slot and word fields of a channel address to match the slot geometry and to fill the landing
address together, because the read ports compare that address whole.

Verification
------------

``sq_hbuf`` is tested inside the DMA unit testbench (sample DMA chapter, Verification). Every landed
word is read back through the array ports after its fetch completes, newest words first so that some
reads find their word still in a landing queue, while other reads aimed at the bank being landed
hold the queues back for a few hundred cycles at a time. The filter store is written at random while
both read ports read either slot, a read of the word being written included.

The unit with its read ports and bank selects as sub-units is proved equivalent with its former
form as one module by eqy (SMT k-induction with Yices at depth 5, the banks, landing queues and
filter copies as black boxes on both sides). ``sq_hbuf`` takes no parameter from the top, so the
proof holds for the D = 16 and D = 4 builds. The proof predates two later changes: the reset of
the queue-hit flag of the read ports, which changes the flag only while ``i_rst_n`` is low, and
the input ``i_read_any`` of the bank selects, which carries the OR of their read ports that
``sq_hbuf`` forms for the queue heads in place of the same OR inside each select.

Downlink
--------

The downlink uses the same buffers, ports and banks.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Buffer
     - Downlink layout
   * - channel slot
     - As uplink. At N = 64 and L = 16 the block fills all 64 words.
   * - filter slot
     - Word ``p * L + j`` holds ``Wq[a][j]`` of the 16 antennas of plane ``p`` in lane ``a``
       (lanes 8 to 15 written as 0 at N = 8), up to 64 words. The write pass writes one word per
       cycle, and precoding reads word ``p * L + j`` on port 0 and, when it straddles, on port 1.
   * - sample buffer
     - The symbol fetches of a group are contiguous in the ring. With ``Ls = max(Lp, 4)``,
       element ``e`` of the group (in symbol order) is in word ``(base + (Ls * e) / 16) mod 768``,
       layer ``l`` in lane ``(Ls * e) mod 16 + l``.

The two sample reads of a cycle read neighbouring elements of one group, which are in the same
word or in adjacent words, so the bank rule always holds. The filter store is read directly and
sees at most two reads and one write per cycle, as in the uplink.
