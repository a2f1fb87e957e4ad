=========================
tmb_tag Microarchitecture
=========================

1 Design
========

tmb_tag inserts an 802.1Q tag or an 802.1ad tag pair after the source
address, rewrites the DSCP of IPv4 frames and updates their header checksum.
It is one register stage. Beat k of a frame leaves in the cycle after it
enters, and the extra beat that a tag can add leaves in the cycle after the
last input beat. The frame length on the wire is the ``wire_len`` that
tmb_tx_sched sends to the MAC.

2 Tag insertion
===============

2.1 Tags
--------

The tag mode comes from ``desc.tag_mode`` and the priority fields from
``desc.prio``, both latched with beat 0. ``desc.prio`` is the urgency table
entry that the source took in the frame's configuration cycle (interface
section 6.5), and tmb_tag does not read the table. The inserted bytes are listed below. TCI is PCP (3 bits), DEI (1 bit) and
VID (12 bits), big-endian.

.. list-table::
   :header-rows: 1

   * - Mode
     - Bytes after the source address
     - Added length
   * - TAG_NONE
     - None
     - 0
   * - TAG_CTAG
     - 0x8100, TCI with ``desc.vid``
     - 4
   * - TAG_STAG
     - 0x88A8, TCI with ``desc.svid``, 0x8100, TCI with ``desc.vid``
     - 8

Both TCIs of an 802.1ad pair carry the same PCP and DEI.

2.2 Realignment
---------------

Beat 0 passes unchanged. Beat 1 leaves with its first four bytes (the end of
the source address) and the first tag word. For TAG_CTAG every later output
beat is the low half of the input beat above the high half of the previous
input beat, held in a carry register. For TAG_STAG the second tag word and the
high half of beat 1 form output beat 2, and every later output beat is the
previous input beat, so the carry register is a whole beat. The last input
beat with n bytes ends the frame as listed below.

.. list-table::
   :header-rows: 1

   * - Mode
     - n
     - Output
   * - TAG_CTAG
     - 1 to 4
     - One beat with n + 4 bytes, ``last``
   * - TAG_CTAG
     - 5 to 8
     - A full beat, then an extra beat with n - 4 bytes, ``last``
   * - TAG_STAG
     - 1 to 8
     - A full beat, then an extra beat with n bytes, ``last``

A TAG_CTAG frame whose last input beat has four bytes, and every TAG_STAG
frame whose last input beat is full, ends in the last byte lane. The extra
beat uses the cycle after the frame, which is always free because the MAC
gap puts at least two cycles between frames at the tagger. Lanes beyond
``keep`` are zero.

3 DSCP and IPv4 checksum
========================

The rewrite is enabled by ``desc.dscp_en``, the DSCP_EN bit that the source
took with ``desc.prio`` (interface section 6.5), latched with beat 0.
tmb_tag reads no configuration field. When the bit is set and bytes 12 and
13 of the untagged input are 0x0800, the TOS byte (input byte 15, beat 1)
becomes ``desc.prio.dscp`` above the original two ECN bits. In the same cycle the one's complement
difference ~m + m' of the 16-bit word at bytes 14 and 15 is registered. At
beat 3 the header checksum (input bytes 24 and 25) is replaced by
~(~HC + (~m + m')), as in RFC 1624 equation 3. Both adders are 16 bits wide
with end-around carry. The rewrite is applied to the input beat before
realignment, so it is independent of the tag mode. Frames with another
EtherType, including frames that arrive already tagged, pass unchanged.

The checksum patch of an order frame is written here as well. tmb_spec_tx
registers the patch (``spec_patch``) in the cycle in which its beat leaves
the builder, and the scheduler's output register delays the beat by the same
cycle, so both arrive together. Each 16-bit lane i of the input beat with
``patch_en[i]`` set is replaced by ``spec_patch`` before realignment, and the
output beat carries ``patch_en`` as zero. The patch beat is beat 6 or later,
never the TOS or checksum beat.

4 Abort
=======

An input beat whose context bit is set in ``spec_abort`` (one bit per
context) in the cycle it arrives is dropped, and the frame state returns to
idle. The bit is selected by the decoded context of the beat, or for the
extra beat by a one-hot register of the frame's context. A pending extra beat
of the named context is dropped too. The abort clears only ``out_valid`` and
the frame state, and the output register still loads the beat with
``out_valid`` low, so the abort input does not fan out to the 64 data bits.
The beat already in the output register is left to tmb_mac, which replaces
it by /E/.

5 Timing
========

The unit is one register stage. Its longest paths, from a Yosys and OpenSTA
run of the unit alone after ``repair_design`` without placement (ASAP7 slow
corner, 2,560 ps clock, 50 ps uncertainty, 1,536 ps input and output delay on
every port), are listed below.

.. list-table::
   :header-rows: 1

   * - Path
     - Logic
     - Delay
   * - ``in_beat`` to ``out_beat``
     - Checksum rewrite (16-bit end-around-carry add), realignment, keep
       mask
     - 615 ps after the input delay
   * - ``spec_abort`` to a frame state flop
     - Context compare, take
     - 322 ps after the input delay
   * - ``delta_q`` to ``out_beat``
     - Checksum rewrite, realignment, keep mask
     - 713 ps

6 Reset
=======

Every register is reset. ``out_valid`` is low during reset, and a frame that
starts in the first cycle after reset is handled normally.

7 Assertions
============

Concurrent assertions check that no input beat arrives while an extra beat is
pending, that each frame starts with ``first`` and has no ``first`` inside,
that a checksum patch comes only in the body of an order frame and that
output ``keep`` is
contiguous from lane 0.

8 Verification
==============

The unit testbench (dv/unit/tag) builds the expected frame with a reference
model that inserts the tags byte by byte and recomputes the IPv4 header
checksum from scratch. It checks every output byte and the timing of every
output beat. The runs are listed below. They were run with
``scripts/run_unit_tests.sh build/unit tag`` and all pass (1,779 frames, 354
ending in the last lane).

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - Modes and lanes
     - Every tag mode with frames of 60 to 75 bytes, so the last input beat
       ends in every lane, IPv4 and ARP
   * - DSCP
     - 400 random frames with ``desc.dscp_en`` on and off, and 64 IPv4 headers
       whose checksum sits near the one's complement wrap
   * - Engine segments
     - 240 IPv4 segments of 60, 74, 160 and 182 bytes in every tag mode, TOS
       0x00, 0x03 and 0xFD rewritten to DSCP 1, one idle cycle between frames
   * - Checksum patch
     - 36 order frames of 74, 128 and 182 bytes in every tag mode, a random
       patch on spec_patch in word 1 of beat 6 or in one word of beat 7 or 8,
       and random values on spec_patch in every other beat
   * - Abort
     - Each tag mode, abort at every beat and in the extra beat's cycle,
       followed by a frame of another context
   * - Table change
     - 96 IPv4 frames with a C-tag or an S-tag pair. The descriptor holds the
       class's table entry, the entry is inverted before beat 0 and the whole
       table is rewritten inside the frame, and the frame must carry the
       descriptor's PCP, DEI and DSCP
   * - DSCP_EN change
     - 96 IPv4 frames in every tag mode whose descriptor has DSCP_EN set or
       clear. glb_cfg.dscp_en holds the other value except for one cycle at
       beat 0, 1 or 2, and the rewrite must follow the descriptor
   * - Back to back
     - 300 frames of up to 1,514 bytes with two idle cycles between them
   * - Reset
     - Reset in mid-frame, no output in reset, frame in the first cycle after
