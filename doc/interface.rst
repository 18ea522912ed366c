==========================================
Idstein-AVCD Interface Specification
==========================================

1. Design
=========

Idstein-AVCD is seen by the host as an APB4 register file, one AXI4 manager and a
level interrupt. The host writes picture descriptors into a ring of four entries
in memory and advances the queue tail over APB. For each descriptor the block
reads the descriptor, the parameter block and the DPB table it points to, checks
them, decodes the picture from its Annex B byte stream, writes the frame in NV12
and the co-located motion records, writes a status record and raises its
interrupt.

Pictures are decoded one at a time, in queue order. The block may read the next
descriptor, its parameter block and its DPB table while the current picture is
still being written.

The C header ``include/ids_regs.h`` gives the register offsets and fields, the
memory structures and the error classes of sections 4, 6 and 10 under the names
used here.

2. Ports
========

The top level ``ids_top`` has one parameter. ``SMALL = 0`` selects the large build
and ``SMALL = 1`` the small build.

The ports are listed below. Every port is synchronous to ``clk``.

=================  =========  =====  ==============================================
Port               Direction  Width  Function
=================  =========  =====  ==============================================
clk                in         1      clock, 333 MHz
rst_n              in         1      hardware reset, synchronous, active low
psel               in         1      APB select
penable            in         1      APB enable
pwrite             in         1      APB write
paddr              in         12     APB byte address
pwdata             in         32     APB write data
pstrb              in         4      APB write byte strobes
pprot              in         3      APB protection, ignored
prdata             out        32     APB read data
pready             out        1      APB ready
pslverr            out        1      APB error
m_axi_awid         out        6      write address ID
m_axi_awaddr       out        40     write address
m_axi_awlen        out        8      write burst length minus one
m_axi_awsize       out        3      always 4 (16 bytes)
m_axi_awburst      out        2      always 1 (INCR)
m_axi_awlock       out        1      always 0
m_axi_awcache      out        4      always 0011
m_axi_awprot       out        3      always 000
m_axi_awqos        out        4      always 0
m_axi_awvalid      out        1      write address valid
m_axi_awready      in         1      write address ready
m_axi_wdata        out        128    write data
m_axi_wstrb        out        16     write byte strobes
m_axi_wlast        out        1      last write beat
m_axi_wvalid       out        1      write data valid
m_axi_wready       in         1      write data ready
m_axi_bid          in         6      write response ID
m_axi_bresp        in         2      write response
m_axi_bvalid       in         1      write response valid
m_axi_bready       out        1      write response ready
m_axi_arid         out        6      read address ID
m_axi_araddr       out        40     read address
m_axi_arlen        out        8      read burst length minus one
m_axi_arsize       out        3      always 4 (16 bytes)
m_axi_arburst      out        2      always 1 (INCR)
m_axi_arlock       out        1      always 0
m_axi_arcache      out        4      always 0011
m_axi_arprot       out        3      always 000
m_axi_arqos        out        4      always 0
m_axi_arvalid      out        1      read address valid
m_axi_arready      in         1      read address ready
m_axi_rid          in         6      read data ID
m_axi_rdata        in         128    read data
m_axi_rresp        in         2      read response
m_axi_rlast        in         1      last read beat
m_axi_rvalid       in         1      read data valid
m_axi_rready       out        1      read data ready
irq                out        1      interrupt, level, active high
=================  =========  =====  ==============================================

Every input is sampled on the rising edge of ``clk``. No output depends
combinationally on an input, except RREADY and BREADY, which equal ``rst_n``. From
the first rising edge with ``rst_n`` low, PRDATA, PREADY, PSLVERR, AWVALID,
WVALID, ARVALID and ``irq`` are zero. AWID, AWADDR, AWLEN, WDATA, WSTRB, WLAST,
ARID, ARADDR and ARLEN are not reset and are defined only while their VALID is
high.

3. Clock and reset
==================

3.1 Hardware reset
------------------

``rst_n`` is sampled on the rising edge of ``clk``. It resets the whole block and
is the AXI interface reset (ARESETn), so the fabric must be reset with it. A
single rising edge with ``rst_n`` low resets the block. No error or completion of
a picture in flight at that edge is counted or reported after it. Outstanding AXI
transactions are abandoned. From the first rising edge with ``rst_n`` low until
reset ends no port accepts a transfer, apart from an APB transfer that ends on
that edge (below). PREADY, RREADY and BREADY are low, no VALID is driven and
``irq`` is low.

An APB transfer whose setup phase is in the last cycle before ``rst_n`` falls has
its access phase in the cycle in which ``rst_n`` is first low. PREADY is high in
that access phase, so the transfer completes at the first rising edge with
``rst_n`` low. A read returns the value that the register held in its setup
phase, and PSLVERR is as decided in that phase. A write has no effect, because
the reset takes precedence on that edge, and every register holds its reset value
after it.

After the hardware reset every register holds its reset value, the queue is empty
(QUEUE_HEAD and QUEUE_TAIL are zero) and decoding is disabled. An APB transfer
whose setup phase falls in the first cycle after ``rst_n`` rises is accepted
normally, with the timing of section 4.1. RREADY and BREADY follow ``rst_n``, so
they are high from the first cycle after reset.

3.2 Soft reset
--------------

A write of 1 to CTRL.SOFT_RESET stops the block in the middle of a picture without
resetting the fabric. The sequence is listed below.

1. STATUS.SOFT_RESET is set in the cycle after the write. The block issues no
   new AR or AW from then on. An AR or AW already presented stays valid until
   it is accepted, as AXI requires.
2. Every W burst whose AW was issued is completed, and every outstanding R and B
   response is accepted and discarded.
3. When nothing is outstanding, the decoding units are held in reset for four
   cycles.
4. In one cycle STATUS.SOFT_RESET is cleared, IRQ_STATUS.SOFT_RESET_DONE is set,
   the queue is emptied (QUEUE_HEAD and QUEUE_TAIL become zero) and
   STATUS.DESC_ERROR and DESC_ERROR are cleared.

With no transfer outstanding, the values of step 4 hold from the tenth cycle
after the access phase of the CTRL write.

CTRL.ENABLE, QUEUE_BASE_LO, QUEUE_BASE_HI, IRQ_ENABLE, IRQ_STATUS and every
counter keep their values. STATUS.BUSY can stay set through step 2 and is clear
from the second cycle of step 3. The APB port is never in reset during a soft reset.
A QUEUE_TAIL write whose setup phase falls while STATUS.SOFT_RESET is set is
refused (section 4.6). Error responses taken in step 2 count in ERR_COUNT5,
except those of a parameter block or DPB table read cut short by the soft
reset. A descriptor fetch that fails in step 2 sets IRQ_STATUS.DESC_ERROR,
and its DESC_ERROR record is cleared in step 4.

A picture counts as done only when the B handshake of its status record write
falls in or before the setup phase of the CTRL write. It sets PIC_DONE and counts
in PIC_COUNT like any other picture. A B response whose handshake falls in the
access phase of the CTRL write or later is taken and dropped. Its picture and
every later one are abandoned. An abandoned picture gets no PIC_DONE interrupt and
the head does not pass it. Its frame buffer, motion buffer and status record may
have been written in part or in full, because accepted bursts are completed. The
host rewrites the descriptors it still wants decoded, starting at ring entry 0.

4. Registers
============

4.1 APB access
--------------

The registers are 32 bits wide on word addresses. PADDR[1:0] and PPROT are
ignored. Reserved register bits read as zero and ignore writes. The completer
inserts no wait state. PREADY is high in the access phase of every transfer
whose setup phase was seen out of reset. If an access phase is already in
progress when ``rst_n`` rises, PREADY rises in the second cycle after reset.

A read returns the value that the register holds in the cycle of its setup
phase. PRDATA is zero in the access phase of a write. PSLVERR is decided in the
setup phase and driven in the access phase only. A write takes effect at the end
of its access phase, so the register holds the new value from the next cycle.

A write changes only the bytes whose PSTRB bit is set. A write with PSTRB equal to
zero to an address in the map changes nothing and gets no error. Writes to
read-only registers are ignored without error. An access to an address outside
the map, a write with PSTRB equal to zero included, returns zero and sets
PSLVERR. The other PSLVERR cases are given with their registers.

4.2 Register map
----------------

The register map is listed below. Offsets are byte addresses on the APB port.

======  =============  ======  ===========  =========================================
Offset  Name           Access  Reset        Function
======  =============  ======  ===========  =========================================
0x000   ID             RO      0x49445301   block identification
0x004   BUILD          RO      build        build parameters
0x008   CTRL           RW      0x00000000   enable and soft reset request
0x00C   STATUS         RO      0x00000008   state of the block and the queue
0x010   QUEUE_BASE_LO  RW      0x00000000   ring base, bits 31 to 6
0x014   QUEUE_BASE_HI  RW      0x00000000   ring base, bits 39 to 32
0x018   QUEUE_TAIL     RW      0x00000000   queue tail count, modulo 8
0x01C   QUEUE_HEAD     RO      0x00000000   queue head count, modulo 8
0x020   IRQ_STATUS     W1C     0x00000000   interrupt causes
0x024   IRQ_ENABLE     RW      0x00000000   interrupt enables
0x028   DESC_ERROR     RO, WC  0x00000000   failed descriptor fetch
0x030   BUSY_CYCLES    RO, WC  0x00000000   cycles with STATUS.BUSY set
0x034   MB_COUNT       RO, WC  0x00000000   macroblocks of decoded pictures
0x038   PIC_COUNT      RO, WC  0x00000000   status records written
0x040   ERR_COUNTc     RO, WC  0x00000000   events of error class c, at 0x040 + 4c
======  =============  ======  ===========  =========================================

The ten error counters ERR_COUNT0 to ERR_COUNT9 occupy 0x040 to 0x064. Offsets
0x02C, 0x03C and 0x068 to 0xFFC are outside the map. WC marks a register that any
write with a non-zero PSTRB clears, whatever the data.

4.3 ID and BUILD
----------------

ID reads 0x49445301. BUILD reads 0x20A01000 in the large build and 0x08480801 in
the small build. Its fields are listed below.

======  ==============  ======  ===========================================
Bits    Field           Large   Small
======  ==============  ======  ===========================================
0       SMALL           0       1
12:4    MAX_WIDTH_MBS   256     128
21:16   CACHE_KB        32      8
23:22   BINS            2       1 (CABAC bins per cycle)
29:24   MAX_READS       32      8 (outstanding AXI reads)
======  ==============  ======  ===========================================

Both builds accept pictures of up to 256 macroblock rows (4,096 lines).

4.4 CTRL
--------

The fields of CTRL are listed below.

====  ==========  =========================================================
Bits  Field       Function
====  ==========  =========================================================
0     ENABLE      1 lets the block fetch descriptors from the queue
1     SOFT_RESET  write 1 to request a soft reset (section 3.2), reads 0
====  ==========  =========================================================

Clearing ENABLE stops the block before its next descriptor fetch. A picture
already fetched is completed, and so is a fetch already started, whose picture is
then decoded. Every CTRL write with PSTRB[0] set writes ENABLE from bit 0, one
that requests a soft reset included. A write of 1 to SOFT_RESET is ignored when
STATUS.SOFT_RESET is set in the write's access phase, but its ENABLE bit is still
written.

4.5 STATUS
----------

The fields of STATUS are listed below.

=====  ===========  ==================================================================
Bits   Field        Function
=====  ===========  ==================================================================
0      BUSY         a descriptor is being fetched or a picture is in flight
1      SOFT_RESET   soft reset in progress
2      QUEUE_FULL   four entries queued
3      QUEUE_EMPTY  no entry queued
4      DESC_ERROR   the queue is halted after a failed descriptor fetch
10:8   COUNT        entries queued, (QUEUE_TAIL - QUEUE_HEAD) modulo 8
=====  ===========  ==================================================================

An entry is queued from the QUEUE_TAIL write that adds it until the head passes
it. QUEUE_FULL, QUEUE_EMPTY and COUNT change in the same cycle as QUEUE_TAIL or
QUEUE_HEAD. STATUS.BUSY stays set from the descriptor fetch until the picture's
interrupt bit is set, and longer while the next descriptor is fetched or waits.
After a failed descriptor fetch it clears unless a picture is in flight.

4.6 Queue registers
-------------------

QUEUE_BASE_LO bits 31 to 6 hold ring base bits 31 to 6. Bits 5 to 0 read as zero.
QUEUE_BASE_HI bits 7 to 0 hold ring base bits 39 to 32. The ring is four
64-byte descriptors, entry i at ring base + 64 x i, and the base is used at every
descriptor fetch. A write with a non-zero PSTRB to either base register is
ignored and sets PSLVERR when, in its setup phase, the queue is not empty,
STATUS.BUSY is set or STATUS.SOFT_RESET is set. QUEUE_BASE_HI takes bits 7 to 0
only with PSTRB[0] set.

QUEUE_TAIL bits 2 to 0 and QUEUE_HEAD bits 2 to 0 count descriptors modulo 8. The
descriptor with count n lives in ring entry n modulo 4. The host writes a
descriptor into entry QUEUE_TAIL modulo 4 and then writes QUEUE_TAIL + 1, modulo 8.
It may add up to four entries with one write. The descriptor read can be issued
from the third cycle after the write's access phase, so the ring entry and every
region of section 6.8 that the host writes must be visible to AXI reads before
the QUEUE_TAIL write starts.

A QUEUE_TAIL write is refused when the new occupancy, (new tail - QUEUE_HEAD)
modulo 8, is above four or below the current occupancy, or when STATUS.SOFT_RESET
is set. Only a write with PSTRB[0] set is checked, and one with PSTRB[0] clear
changes nothing and gets no error. A refused write leaves QUEUE_TAIL unchanged
and sets PSLVERR. Nothing else changes. No interrupt is raised, no counter moves
and a fetch in progress goes on. The check is made in the setup phase of the
write. The head only advances, so a head advance before the access phase cannot
turn an accepted write into an overfill.

QUEUE_HEAD advances by one when the picture's status record write receives its
B response, together with IRQ_STATUS.PIC_DONE. With the B handshake (BVALID and
BREADY high) in cycle P, QUEUE_HEAD and IRQ_STATUS hold their new values from
cycle P+2, so an APB read whose setup phase falls in P+2 returns both. ``irq``
and the counters follow in P+3 (sections 4.7 and 4.9). From the
QUEUE_TAIL write until the head passes it, a ring entry, its parameter block,
its DPB table and the other regions of section 6.8 belong to the block and must
not be changed by the host.

4.7 IRQ_STATUS and IRQ_ENABLE
-----------------------------

The interrupt causes are listed below. IRQ_ENABLE has the same layout.

====  ===============  ===================================================================
Bit   Field            Set when
====  ===============  ===================================================================
0     PIC_DONE         a status record write received its B response
1     PIC_ERROR        as PIC_DONE, and the record is rejected or has an error flag set
2     DESC_ERROR       a descriptor fetch failed (section 4.8)
3     SOFT_RESET_DONE  a soft reset finished
====  ===============  ===================================================================

A write of 1 to an IRQ_STATUS bit clears it. When an event sets a bit in the
same cycle as a write clears it, the bit stays set. The output ``irq`` is the
registered OR of IRQ_STATUS AND IRQ_ENABLE, so it follows a change of either
register by one cycle.

4.8 DESC_ERROR
--------------

A descriptor fetch fails when the descriptor read returns an error response or
the descriptor's status address is not 256-byte aligned, because the block then
has nowhere to write a status record. The block records the failure in
DESC_ERROR, sets IRQ_STATUS.DESC_ERROR and STATUS.DESC_ERROR and halts the queue.
The head does not pass the failed entry. The fields are listed below.

=====  ============  ===========================================================
Bits   Field         Function
=====  ============  ===========================================================
2:0    HEAD          queue count of the failed entry, ring entry HEAD modulo 4
8      READ          the descriptor read returned SLVERR or DECERR
9      STATUS_ALIGN  the read succeeded and STATUS_ADDR is not 256-byte aligned
31     VALID         a failure is recorded
=====  ============  ===========================================================

Any write to DESC_ERROR with a non-zero PSTRB clears it and STATUS.DESC_ERROR,
and the block fetches the failed entry (DESC_ERROR.HEAD) again. This is not
always the entry at QUEUE_HEAD. The next descriptor is fetched while the current
picture is in flight (section 9), so a failure of that fetch records HEAD equal
to QUEUE_HEAD + 1 while QUEUE_HEAD still counts the picture in flight. That
picture completes normally and the head advances to the failed entry, whether
the clearing write comes before or after it. A soft reset also clears DESC_ERROR
and empties the queue. DESC_ERROR, STATUS.DESC_ERROR and IRQ_STATUS.DESC_ERROR
are set in one cycle. A clearing write whose access phase falls in that cycle
wins, so the failure is not recorded and the entry is fetched again.

4.9 Counters
------------

Every counter is 32 bits wide, saturates at 0xFFFFFFFF and is cleared by any write
with a non-zero PSTRB. A counter adds the events of a cycle in the next cycle. A
clearing write sets the counter to the events of its setup phase, and the events
of its access phase are added after it, so every event from the setup phase on
is counted afterwards and every earlier one is cleared. The counters are listed
below.

===========  ===========================================================================
Counter      Counts
===========  ===========================================================================
BUSY_CYCLES  cycles with STATUS.BUSY set
MB_COUNT     WIDTH_MBS x HEIGHT_MBS for every picture that is not rejected, concealed
             macroblocks included, added at its status write
PIC_COUNT    status records written, rejected pictures included
ERR_COUNTc   error events of class c (section 10.1), one per report of each unit
===========  ===========================================================================

PIC_COUNT and MB_COUNT count a picture's completion as an event of cycle P+1,
where P is the cycle of its status write's B handshake (section 4.6). They hold
the new count from cycle P+3, one cycle after QUEUE_HEAD and IRQ_STATUS.PIC_DONE
and in the cycle in which ``irq`` rises. A read of either counter whose setup
phase falls in P+2 returns the old count.

ERR_COUNT5 also counts the reads that the block makes to set up a picture and
a status record write whose B response is SLVERR or DECERR. The descriptor read,
the parameter block read and the DPB table read each count one event when any
of their beats returns an error, however many of their bursts failed. A status
record write counts one event (section 10.2). No status record reports these
events.

5. Picture processing
=====================

5.1 Normal operation
--------------------

While CTRL.ENABLE is set, the queue holds an entry and STATUS.DESC_ERROR is clear,
the block reads the descriptor at the head (one 64-byte burst), then the parameter
block and the DPB table it points to. It checks them (section 5.2), hands the
picture to the decoding units and decodes every NAL unit of the byte stream. When
every NAL unit has been read, every macroblock has been decoded or concealed,
every slice of the picture has been taken or dropped, every co-located motion
read of the picture has received its last R beat, and every frame pixel write and
every co-located motion write of the picture has received its B response, the
block writes the status record. The record therefore holds every class and every
dropped slice of the picture, also of slices that follow its last macroblock, and
the AXI errors of its co-located motion reads. No co-located motion read of a
picture is issued after its status record. When the status record write has
received its B response, QUEUE_HEAD advances and IRQ_STATUS.PIC_DONE is set
(and PIC_ERROR when the record shows a rejection or an error) in one cycle, two
cycles after the B handshake. ``irq``, PIC_COUNT and MB_COUNT follow one cycle
later (section 4.6).

5.2 Set-up checks
-----------------

The block checks everything it fetched before the first write of a picture. The
checks are listed below with the bit that each sets in the status record's
REJECT_REASON.

===  ============  ============================================================================
Bit  Name          Picture rejected when
===  ============  ============================================================================
0    PARAM_READ    the parameter block read returned SLVERR or DECERR
1    DPB_READ      the DPB table read returned SLVERR or DECERR
2    WIDTH         WIDTH_MBS is zero or above BUILD.MAX_WIDTH_MBS
3    HEIGHT        HEIGHT_MBS is zero, above 256, or odd while FRAME_MBS_ONLY is zero
4    PITCH         PITCH is below 16 x WIDTH_MBS or not a multiple of 64
5    ALIGN         a base address breaks its alignment rule (below)
6    SLOT          CUR_SLOT, taken as a 32-bit value, is 17 or above
7    CUR_REF       the current slot is VALID and has REF_TOP or REF_BOTTOM set
===  ============  ============================================================================

The ALIGN check applies the alignments of section 6 to PARAM_ADDR and DPB_ADDR,
to LUMA_BASE, CHROMA_BASE and MOTION_BASE of the current slot and of every slot
with VALID set, and in the small build to SPILL_BASE.

When SLOT or the ALIGN rule on PARAM_ADDR or DPB_ADDR fails, the parameter block
and DPB table are not read. When a read returns an error, the checks of the data
it returned are skipped. REJECT_REASON holds every check that failed among those
evaluated.

5.3 Rejection
-------------

A rejected picture makes no frame pixel write and no co-located motion write, and
its byte stream is not read. Its status record has DONE, REJECTED and ERROR set,
the ERR_REJECT flag (and ERR_AXI after a read error), REJECT_REASON, TAG and
CYCLES. Its other fields are zero. It raises PIC_DONE and PIC_ERROR like any other
picture and counts in PIC_COUNT and ERR_COUNT6, not in MB_COUNT.

When the descriptor read itself fails, no status record can be written. The
failure is reported in DESC_ERROR (section 4.8).

6. Memory structures
====================

The structures that the block reads and writes are listed below. Every
multi-byte field is little-endian. An address field is 8 bytes wide, holds a
byte address in bits 39 to 0 and has bits 63 to 40 ignored. Reserved fields
must be written as zero by the host and are written as zero by the block.

========================  ==================================  ==========  =======  =======
Structure                 Size in bytes                       Alignment   Writer   Section
========================  ==================================  ==========  =======  =======
descriptor ring           4 x 64                              64          host     6.1
byte stream               STREAM_LEN                          none        host     6.1
parameter block           1,536                               64          host     6.2
DPB table                 17 x 64                             64          host     6.3
status record             256                                 256         block    6.4
co-located motion buffer  128 x WIDTH_MBS x HEIGHT_MBS        256         block    6.5
luma plane                PITCH x 16 x HEIGHT_MBS             64          block    6.6
chroma plane              PITCH x 8 x HEIGHT_MBS              64          block    6.6
spill region              2,048 x WIDTH_MBS (small build)     4,096       block    6.7
========================  ==================================  ==========  =======  =======

The ring base registers hold no bits below bit 6 (section 4.6). A status
address that breaks its alignment fails the descriptor fetch (section 4.8), and
any other misaligned address rejects the picture (section 5.2).

6.1 Descriptor
--------------

A descriptor is 64 bytes. Its fields are listed below.

======  ====  =====================  ===============================================
Offset  Size  Field                  Meaning
======  ====  =====================  ===============================================
0x00    8     STREAM_ADDR            byte stream address, bits 39 to 0, any alignment
0x08    4     STREAM_LEN             byte stream length in bytes
0x0C    4     CUR_SLOT               DPB slot of the current picture, 0 to 16
0x10    8     PARAM_ADDR             parameter block address, bits 39 to 0
0x18    8     DPB_ADDR               DPB table address, bits 39 to 0
0x20    8     STATUS_ADDR            status record address, bits 39 to 0
0x28    4     PREV_POC_MSB           prevPicOrderCntMsb, signed
0x2C    4     PREV_POC_LSB           prevPicOrderCntLsb
0x30    4     PREV_FRAME_NUM_OFFSET  prevFrameNumOffset
0x34    4     PREV_FRAME_NUM         bits 15 to 0, frame_num of the previous picture
0x38    4     TAG                    copied into the status record
0x3C    4     reserved
======  ====  =====================  ===============================================

The byte stream holds every NAL unit of one picture in Annex B form. The POC state
fields are the values that ITU-T H.264, clause 8.2.1 defines for the picture
preceding the current one, after any memory_management_control_operation equal
to 5 has been applied.

6.2 Parameter block
-------------------

The parameter block is 1,536 bytes at PARAM_ADDR. The block reads bytes 0x000 to
0x11F during set-up, and the POC cycle table at 0x200 while decoding a picture
with POC type 1. The sequence and picture fields are listed below, with the
header's name for the 32-bit word that holds each.

======  ==============  =====  ==========================  ============================================
Offset  Word            Bits   Field                       Meaning
======  ==============  =====  ==========================  ============================================
0x00    SIZE            8:0    WIDTH_MBS                   PicWidthInMbs
0x00    SIZE            24:16  HEIGHT_MBS                  FrameHeightInMbs
0x04    PITCH           15:0   PITCH                       line pitch of both planes, bytes
0x08    SEQ             0      FRAME_MBS_ONLY              frame_mbs_only_flag
0x08    SEQ             1      MBAFF                       mb_adaptive_frame_field_flag
0x08    SEQ             2      DIRECT_8X8_INFERENCE        direct_8x8_inference_flag
0x08    SEQ             7:4    LOG2_MAX_FRAME_NUM_MINUS4   log2_max_frame_num_minus4
0x08    SEQ             9:8    POC_TYPE                    pic_order_cnt_type
0x08    SEQ             15:12  LOG2_MAX_POC_LSB_MINUS4     log2_max_pic_order_cnt_lsb_minus4
0x08    SEQ             16     DELTA_POC_ALWAYS_ZERO       delta_pic_order_always_zero_flag
0x08    SEQ             28:24  MAX_NUM_REF_FRAMES          max_num_ref_frames
0x0C    POC_CYCLE_LEN   7:0    POC_CYCLE_LEN               num_ref_frames_in_pic_order_cnt_cycle
0x10    OFFSET_NON_REF  31:0   OFFSET_NON_REF              offset_for_non_ref_pic, signed
0x14    OFFSET_T2B      31:0   OFFSET_T2B                  offset_for_top_to_bottom_field, signed
0x18    EXPECTED_DELTA  31:0   EXPECTED_DELTA              ExpectedDeltaPerPicOrderCntCycle, signed
0x1C    PIC             0      ENTROPY_CODING_MODE         entropy_coding_mode_flag
0x1C    PIC             1      BOTTOM_FIELD_POC_PRESENT    bottom_field_pic_order_in_frame_present_flag
0x1C    PIC             2      WEIGHTED_PRED               weighted_pred_flag
0x1C    PIC             4:3    WEIGHTED_BIPRED             weighted_bipred_idc
0x1C    PIC             5      DEBLOCKING_CONTROL_PRESENT  deblocking_filter_control_present_flag
0x1C    PIC             6      CONSTRAINED_INTRA_PRED      constrained_intra_pred_flag
0x1C    PIC             7      REDUNDANT_PIC_CNT_PRESENT   redundant_pic_cnt_present_flag
0x1C    PIC             8      TRANSFORM_8X8_MODE          transform_8x8_mode_flag
0x1C    PIC             20:16  NUM_REF_IDX_L0              num_ref_idx_l0_default_active_minus1
0x1C    PIC             28:24  NUM_REF_IDX_L1              num_ref_idx_l1_default_active_minus1
0x20    QP              6:0    PIC_INIT_QP_MINUS26         pic_init_qp_minus26, signed
0x20    QP              12:8   CHROMA_OFFSET               chroma_qp_index_offset, signed
0x20    QP              20:16  SECOND_CHROMA_OFFSET        second_chroma_qp_index_offset, signed
0x28    SPILL_BASE      39:0   SPILL_BASE                  spill region, small build, 8 bytes
======  ==============  =====  ==========================  ============================================

Offsets 0x24, 0x30 to 0x3F and every bit not listed are reserved. The large build
ignores SPILL_BASE and makes no spill access. In the small build the spill
region belongs to the block while a picture of this parameter block is in
flight. Its layout is given in section 6.7.

The scaling matrices follow at 0x40. They are the weight-scale matrices after the
fall-back rules of ITU-T H.264, clause 7.4.2.1.1 (Flat_4x4_16 and Flat_8x8_16 when
no matrix is sent), one byte per entry in raster order. Byte 4y + x of a 4x4
matrix, or 8y + x of an 8x8 matrix, holds the weight of the coefficient with
horizontal frequency x and vertical frequency y. The host maps each list from its
coded order to raster order with the frame zig-zag scan, for field macroblocks as
well. The matrices are listed below.

======  =====  ==============================
Offset  Bytes  Matrix
======  =====  ==============================
0x040   16     4x4 Intra Y
0x050   16     4x4 Intra Cb
0x060   16     4x4 Intra Cr
0x070   16     4x4 Inter Y
0x080   16     4x4 Inter Cb
0x090   16     4x4 Inter Cr
0x0A0   64     8x8 Intra Y
0x0E0   64     8x8 Inter Y
======  =====  ==============================

The POC cycle table at 0x200 holds 256 signed 32-bit entries. Entry i is the sum
of offset_for_ref_frame[0] to offset_for_ref_frame[i], modulo 2 to the power 32,
for i below POC_CYCLE_LEN. The other entries are not read. Bytes
0x120 to 0x1FF are reserved and are not read.

When FRAME_MBS_ONLY is 1 the block takes MBAFF as 0, whatever its value in the
parameter block, as ITU-T H.264 infers mb_adaptive_frame_field_flag. The
combination is not a reason for rejection.

6.3 DPB table
-------------

The DPB table is 17 slots of 64 bytes at DPB_ADDR, slot s at DPB_ADDR + 64 x s.
A picture keeps its slot for its whole life in the DPB. The current picture's
buffers are given in slot CUR_SLOT. The fields of a slot are listed below.

======  =====  ===========  =================================================
Offset  Bits   Field        Meaning
======  =====  ===========  =================================================
0x00    0      VALID        the slot holds a picture
0x00    1      LONG_TERM    long-term reference
0x00    2      REF_TOP      top field used for reference
0x00    3      REF_BOTTOM   bottom field used for reference
0x04    15:0   FRAME_NUM    FrameNum, or LongTermFrameIdx when LONG_TERM is set
0x08    31:0   POC_TOP      TopFieldOrderCnt, signed
0x0C    31:0   POC_BOTTOM   BottomFieldOrderCnt, signed
0x10    39:0   LUMA_BASE    luma plane base, 8 bytes
0x18    39:0   CHROMA_BASE  chroma plane base, 8 bytes
0x20    39:0   MOTION_BASE  co-located motion buffer base, 8 bytes
0x28    all    reserved     24 bytes
======  =====  ===========  =================================================

A slot is a reference when VALID is set and REF_TOP or REF_BOTTOM is set. The
current slot must not be a reference. Its VALID bit may be either value.

6.4 Status record
-----------------

The status record is 256 bytes at STATUS_ADDR, written as one 16-beat burst. Its
fields are listed below, with the header's name for the 32-bit word that holds
each.

======  =============  =====  =============  ========================================================
Offset  Word           Bits   Field          Meaning
======  =============  =====  =============  ========================================================
0x00    RESULT         0      DONE           always 1
0x00    RESULT         1      REJECTED       the picture was rejected (section 5.3)
0x00    RESULT         2      ERROR          ERR_FLAGS is not zero
0x04    ERR_FLAGS      9:0    ERR_FLAGS      error classes seen during the picture, bit c for class c
0x08    REJECT_REASON  7:0    REJECT_REASON  failed set-up checks (section 5.2)
0x0C    TAG            31:0   TAG            TAG of the descriptor
0x10    POC_TOP        31:0   POC_TOP        TopFieldOrderCnt of the picture, signed
0x14    POC_BOTTOM     31:0   POC_BOTTOM     BottomFieldOrderCnt of the picture, signed
0x18    PIC_INFO       15:0   FRAME_NUM      frame_num
0x18    PIC_INFO       17:16  NAL_REF_IDC    nal_ref_idc
0x18    PIC_INFO       18     IDR            IdrPicFlag
0x1C    MARKING        0      NO_OUTPUT      no_output_of_prior_pics_flag
0x1C    MARKING        1      LONG_TERM_REF  long_term_reference_flag
0x1C    MARKING        2      ADAPTIVE       adaptive_ref_pic_marking_mode_flag
0x1C    MARKING        3      OVERFLOW       more than 12 operations were sent
0x1C    MARKING        11:8   MMCO_COUNT     operations stored, 0 to 12
0x20    SLICE_COUNT    15:0   SLICE_COUNT    slices decoded, closed slices included, dropped ones not
0x24    CONCEALED      16:0   CONCEALED      concealed macroblocks
0x28    CYCLES         31:0   CYCLES         cycles of the picture (below), saturating at 0xFFFFFFFF
0x2C    reserved       all    reserved       20 bytes
0x40    MMCO           all    MMCO           12 entries of 8 bytes, entry k at 0x40 + 8k
0xA0    reserved       all    reserved       96 bytes
======  =============  =====  =============  ========================================================

The fields of MMCO entry k are listed below. Entries from MMCO_COUNT on are zero.

======  =====  ====  ===========================================================
Offset  Bits   Name  Meaning
======  =====  ====  ===========================================================
0       2:0    OP    memory_management_control_operation, 1 to 6
0       15:8   ARG1  long_term_frame_idx or max_long_term_frame_idx_plus1
4       31:0   ARG0  difference_of_pic_nums_minus1 or long_term_pic_num
======  =====  ====  ===========================================================

The picture fields (0x10 to 0x1C) come from the first slice header of the picture.
CYCLES counts from the cycle after the block takes the fetched picture, which
follows the previous picture's PIC_DONE, up to and including the cycle in which
the status write request is accepted inside the block, a few cycles ahead of its
AW. For a rejected picture it counts the cycles until that request is accepted.

6.5 Co-located motion buffer
----------------------------

Every decoded picture writes one 128-byte record per macroblock to the current
slot's motion buffer, the record of macroblock address a at MOTION_BASE + 128 x a.
In an MBAFF frame a is the standard's macroblock address (2 x pair + bottom). The
buffer is 128 x WIDTH_MBS x HEIGHT_MBS bytes. The block reads the records of a
reference slot's buffer when it decodes B slices. In an MBAFF frame a direct
macroblock reads the records of both macroblocks of the co-located pair. A B
slice reads no more than the buffer's size from it, and no more than twice
that in an MBAFF frame, so a record is never fetched again and again while the
slice waits for it.

The record has 16 block entries of 8 bytes, entry b at 8 x b, where b is the 4x4
luma block index of ITU-T H.264, clause 6.4.3. Every entry is written, whatever
direct_8x8_inference_flag is, because under direct_8x8_inference a frame
macroblock of an MBAFF frame over a field pair reads the outer-column block of
any 4x4 row (ITU-T H.264, clause 8.4.1.2.1). The fields of a block entry are
listed below.

======  =====  ========  =============================================================
Offset  Bits   Field     Meaning
======  =====  ========  =============================================================
0       15:0   MV_X      horizontal motion vector, quarter samples, signed
2       15:0   MV_Y      vertical motion vector, quarter samples, signed
4       4:0    REF_IDX   refIdxCol, the reference index as the block used it
5       4:0    SLOT      slot of the picture the block referred to
5       5      PARITY    bottom field referred to (field macroblocks only)
5       6      LIST      1 when the motion is taken from list 1
5       7      PRED      the block has motion (predFlagL0 or predFlagL1 was 1)
6       0      INTRA     the macroblock is intra (same in every entry)
6       1      FIELD     the macroblock is a field macroblock (same in every entry)
7       7:0    reserved
======  =====  ========  =============================================================

An entry holds the list 0 motion when predFlagL0 is 1 and the list 1 motion
otherwise (LIST set), as ITU-T H.264, clause 8.4.1.2.1 selects mvCol and refIdxCol.
For field macroblocks MV_Y is in field units and REF_IDX indexes the field list.
A reader takes the frame or field mode of the co-located pair from FIELD of the
record at the current macroblock's address.
An intra macroblock has PRED, MV_X, MV_Y, REF_IDX, SLOT, PARITY and LIST at zero.

A concealed macroblock with a concealment reference is written as an inter
macroblock with PRED 1, LIST 0, REF_IDX 0, zero motion, SLOT the concealment
reference and PARITY 0. A concealed macroblock without any reference is written as
intra.

Long-term status is not stored. A reader takes it from the current DPB table by
SLOT.

6.6 Frame buffers
-----------------

Frames are NV12. The luma sample (x, y) is at LUMA_BASE + PITCH x y + x. The
chroma pair of chroma position (x, y) is at CHROMA_BASE + PITCH x y + 2x (Cb) and
the next byte (Cr). With a height of 16 x HEIGHT_MBS lines, a luma buffer is
PITCH x height bytes and a chroma buffer PITCH x height / 2 bytes. Every slot's
buffers use the PITCH and size of the current parameter block. The frame is
written whole, and cropping is left to the host.

The block writes every byte of columns 0 to 16 x WIDTH_MBS - 1 of every line of
the current slot's buffers, each exactly once per picture. Bytes of a line beyond
the width are never written. Reads of reference pictures stay inside the buffers
of the slots the DPB table lists.

6.7 Spill region
----------------

In the small build a picture wider than 16 macroblocks keeps its line stores in
the spill region at SPILL_BASE. A picture of WIDTH_MBS columns gives each of the
four line stores 512 x WIDTH_MBS bytes, store n starting at SPILL_BASE + 512 x
WIDTH_MBS x n. The record of column c sits at the store's start + STRIDE x c and
holds the bottom edge of the macroblock (or MBAFF pair) of that column in the
latest row written. A record of at most 16 beats fills the first 16-byte beats of
its slot, and the other beats of the slot are written as zero. A record of more
than 16 beats is written and read as two bursts, its first 16 beats and the
rest, and the beats of its slot past the record are not written. The stores are
listed below.

=====  ============================  ========  ======  ==========================
Store  Contents                      Record    STRIDE  Columns per full burst
=====  ============================  ========  ======  ==========================
0      motion and intra modes        6 beats   128     2
1      entropy neighbour context     3 beats   64      4
2      unfiltered bottom samples     4 beats   64      4
3      deblocking rows, parameters   17 beats  512     1, in two bursts
=====  ============================  ========  ======  ==========================

Each store writes a row's records in column order as bursts of a full group of
columns, aligned to the burst size, and single columns at the end of the row. It
reads them back in the same order while the next row is decoded. The last row of
a picture is not written. The region's contents have no meaning to the host and
are not kept from one picture to the next. A picture of at most 16 columns makes
no access to the region.

6.8 Ownership and overlap
-------------------------

The memory regions of one picture are listed below. Each belongs to the block
from the QUEUE_TAIL write that queues the picture until QUEUE_HEAD passes it.

==============================  ============================================  ==========
Region                          Bytes                                         Access
==============================  ============================================  ==========
ring entry                      64 at ring base + 64 x (count modulo 4)       read
parameter block                 0x000 to 0x11F, POC cycle table entries used  read
DPB table                       1,088 at DPB_ADDR                             read
byte stream                     STREAM_LEN at STREAM_ADDR, widened to whole   read
                                16-byte beats
reference slots' buffers        luma, chroma and motion buffers               read
current slot's buffers          luma, chroma and motion buffers               written
status record                   256 at STATUS_ADDR                            written
spill region (small build)      2,048 x WIDTH_MBS at SPILL_BASE               both
==============================  ============================================  ==========

A region that is written must not overlap any other region of the same picture.
Regions that are only read may overlap, so pictures can share a parameter block
or a DPB table. The block does not check these rules. When regions overlap,
every access still stays inside the regions listed, but the order of the
accesses that meet there is free and the bytes they share are undefined.

No write of a picture is issued before the previous picture's status record has
its B response, so consecutive pictures can share a spill region. The reference
cache is cleared when each picture starts and the block keeps no other memory
data from one picture to the next, so the host may rewrite any buffer once every
picture that uses it has passed the head.

7. Interrupt
============

``irq`` is high while (IRQ_STATUS AND IRQ_ENABLE) is not zero. It is a level
output, registered, and low during the hardware reset.

8. AXI manager
==============

8.1 Transactions
----------------

Every transaction is an INCR burst of 16-byte beats (AxSIZE 4) of 1, 2, 4, 8 or
16 beats whose address is a multiple of its length in bytes, so no burst crosses
a 4 KB boundary. Reads and writes are never locked or exclusive. The block reads
bit 1 of RRESP and BRESP only, so OKAY and EXOKAY count as success and SLVERR
and DECERR as errors. The traffic is
listed below.

=========================  ======  ===============================================
Traffic                    Beats   Address
=========================  ======  ===============================================
descriptor read            4       ring base + 64 x entry
parameter block read       1..16   PARAM_ADDR to PARAM_ADDR + 0x11F
POC cycle table read       1       the beat of PARAM_ADDR + 0x200 + 4 x i
DPB table read             1..16   DPB_ADDR to DPB_ADDR + 0x43F
byte stream read           1..16   inside STREAM_ADDR to STREAM_ADDR + STREAM_LEN
status record write        16      STATUS_ADDR
frame write-back           4       plane base + PITCH x y + 64 x (mb_x / 4)
co-located motion          8       MOTION_BASE + 128 x a, one record a burst
reference fill             4, 8    inside the luma and chroma buffers of references
row spill (small build)    1..16   SPILL_BASE + 512 x WIDTH_MBS x store + STRIDE x c
                                   (+ 256 for the second burst of a long record)
=========================  ======  ===============================================

A byte stream read may cover bytes before STREAM_ADDR in its first 16-byte beat
and bytes after the stream's end in its last beat. The frame write-back combines
the rows of four horizontally adjacent macroblocks into one 64-byte burst. At the
right edge of a picture whose width is not a multiple of four macroblocks, the
beats beyond the width carry a WSTRB of zero. Every other write beat has every
WSTRB bit set.

Every byte of the frame is written exactly once. The order of the write-back
bursts is free. A burst covers one picture row, so in an MBAFF frame the rows
of a field macroblock pair are written interleaved, as the picture holds them.

8.2 IDs
-------

The IDs are listed below. Read and write IDs are separate AXI spaces.

===========  ==================================  ===================================
ID           Reads                               Writes
===========  ==================================  ===================================
0x00..0x03   descriptor, parameter, DPB table    status record
0x04..0x07   byte stream                         not used
0x08..0x0F   not used                            frame write-back
0x10..0x17   co-located motion                   co-located motion
0x18..0x1F   row spill                           row spill
0x20..0x3F   reference fills, one ID per miss    not used
===========  ==================================  ===================================

The POC cycle table is part of the parameter block, and its one-beat reads use
ID 0x00. Row spill uses ID 0x18 + store, 0x18 to 0x1B. Each read ID and each
write ID outside the frame write-back range has at most one transaction
outstanding. Frame write-back uses its eight IDs in turn, 0x08 first after a
hardware reset and continuing across a soft reset, and has at most 16 bursts
outstanding, so one of its IDs can have two. Responses with different IDs may
return in any order.

8.3 Outstanding reads
---------------------

At most BUILD.MAX_READS reads (32 large, 8 small) are outstanding. The read classes
are set-up and stream reads (IDs 0x00 to 0x07), co-located motion and spill reads
(0x10 to 0x1F) and reference fills (0x20 to 0x3F). A class with a request pending
always has one outstanding read available to it, so no class starves another, and
a class with no request pending holds no slot.

8.4 Ordering rules
------------------

Three rules keep the port free of deadlock.

1. A read is issued only when the place for its whole response is reserved, so
   RREADY is high in every cycle out of reset.
2. AW is issued only when the whole burst's data is buffered, and W beats follow
   AW order without gaps inside a burst. No W beat is presented before its
   burst's AW handshake. BREADY is high in every cycle out of reset.
3. A read of data the block wrote itself (spilled rows) is issued only after that
   write's B response.

Reads of reference pictures and co-located records never meet writes of the
current picture, because the current slot is never a reference of itself.

9. Concurrent events
====================

Where two requests meet on one register, address or resource, the outcome is
listed below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - QUEUE_TAIL write while a descriptor is fetched
     - The write is accepted. The fetch goes on with the entry it started, which
       was queued before. The new entries are fetched in order after it.
   * - QUEUE_TAIL write past a full queue
     - Refused as in section 4.6. PSLVERR is set, QUEUE_TAIL and every other
       register keep their values and no interrupt is raised.
   * - QUEUE_TAIL write in the cycle the head advances
     - The occupancy check uses the head of the write's setup phase.
   * - Status record write against the interrupt
     - PIC_DONE is set and QUEUE_HEAD advances only after the status write's B
       response, from the second cycle after its handshake (section 4.6), so a
       record is in memory when the host sees its interrupt.
   * - Frame and motion writes against the status write
     - The status write's AW is issued only after every frame pixel write and
       every co-located motion write of the picture has its B response, and
       every co-located read of the picture has its last R beat.
   * - Spill read against its write
     - The read is issued only after the write's B response.
   * - Event and W1C on one IRQ_STATUS bit in one cycle
     - The bit stays set.
   * - Event and clear of one counter in one cycle
     - The counter holds the events of that cycle.
   * - Soft reset against outstanding transfers
     - No new AR or AW. Accepted W bursts complete. Every R and B response is
       taken and dropped. The decoding state is reset only when nothing is
       outstanding.
   * - Soft reset against a status write's B response
     - A B handshake in or before the setup phase of the CTRL write completes
       the picture. One in the access phase or later is dropped and the picture
       is abandoned.
   * - APB access in the first cycle after a reset
     - Accepted normally, with PREADY in its access phase. The APB port is not
       reset by a soft reset.
   * - Hardware reset against outstanding transfers
     - Every transaction is abandoned and the fabric is reset with the block.
   * - Prefetch of the next descriptor against the current picture
     - The next descriptor, parameter block and DPB table may be read while the
       current picture is written. They are not used before the current status
       record has its B response.
   * - Base register write while busy
     - Ignored, PSLVERR set.
   * - Two APB writes to one register while a picture runs
     - Each takes effect at the end of its access phase, so the later value
       stands. The picture in flight uses only what it fetched from memory. The
       fetch reads CTRL.ENABLE and the queue registers before each descriptor,
       and the base registers cannot change while STATUS.BUSY is set.
   * - CTRL.ENABLE cleared during a descriptor fetch
     - The fetch and its picture complete. No further descriptor is fetched.
   * - QUEUE_TAIL write during a soft reset
     - Refused from the cycle after the CTRL write's access phase until
       STATUS.SOFT_RESET clears. PSLVERR is set.
   * - Soft reset request during a soft reset
     - The request is ignored and the running soft reset goes on. The write's
       ENABLE bit is written.
   * - DESC_ERROR clear in the cycle a failure is recorded
     - The clear wins. IRQ_STATUS.DESC_ERROR is still set, and the entry is
       fetched again.
   * - IRQ_ENABLE write and an IRQ_STATUS event in one cycle
     - Both take effect, and ``irq`` follows them in the next cycle.
   * - Hardware reset in the middle of a burst
     - The burst is left incomplete at the port. The fabric must be reset with
       the block.
   * - Two writes of the block to one address
     - None within a picture. Every frame byte, motion record and status record
       byte is written once, and a spill slot is written again only after its
       record has been read back (section 6.7).
   * - Reference reads of the frame being written
     - None. The current slot is never a reference (section 5.2), and buffers
       that the host lets overlap follow section 6.8.
   * - Two pictures against one spill region or buffer
     - The next picture's writes start only after the current status record has
       its B response (section 6.8).

10. Errors and concealment
==========================

10.1 Error classes
------------------

The error classes are listed below. Bit c of ERR_FLAGS and ERR_COUNTc belong to
class c.

=====  ===========  ==========================================================
Class  Name         Event
=====  ===========  ==========================================================
0      TRUNC        slice data ended early, or a stream read went past its end
1      SYNTAX       illegal code or syntax value out of range
2      MB_COUNT     macroblock count ran past the picture, or no slice covered some
                    macroblocks
3      CABAC_TERM   end_of_slice_flag equal to 1 before the byte of the stop bit
4      RANGE        a value was saturated at the standard's range
5      AXI          SLVERR or DECERR response, one event per burst (set-up reads
                    one per region, section 4.9)
6      REJECT       picture rejected by its set-up checks
7      REF_MISSING  an active reference list entry held no picture
8      SLICE_DROP   slice dropped, its first macroblock below the decoding position
9      UNSUPPORTED  data partitioning, field picture, SP or SI slice
=====  ===========  ==========================================================

NAL units other than coded slices (types 1 and 5) are skipped. A NAL unit of type
2 to 4 (data partitioning), a slice of a field picture and an SP or SI slice are
flagged as UNSUPPORTED and skipped. These are the only sources of UNSUPPORTED.
The parameter block has no slice group field, so the block cannot detect slice
groups, which the High profile does not allow. The host must not queue a picture
whose PPS has num_slice_groups_minus1 above zero. Its slice headers are parsed as
if it had one slice group and its output is undefined, but the picture completes
and its writes stay inside its buffers (section 10.2). A NAL unit whose
forbidden_zero_bit is 1 is flagged as SYNTAX and skipped. Macroblocks that only
skipped slices cover are concealed as section 10.2 gives.

10.2 Behaviour
--------------

A slice that ends early, holds illegal syntax, runs past the picture or ends its
CABAC data in the wrong place is closed and flagged. The macroblock in which the
error was found and the rest of the slice, up to the next slice's first
macroblock or the end of the picture, are concealed. A macroblock completed
before the error is kept. Under CAVLC a slice ends early when an mb_skip_run or
a macroblock reads the rbsp_stop_one_bit or a later bit, whatever those bits
decode to. Under CABAC it ends early when the arithmetic decoding engine reads a
bit after the rbsp_stop_one_bit. The engine of a conforming slice reads the stop
bit as the last bit of its final code word (clauses 9.3.3.2.2.3 and 9.3.4.5)
and never a later one. An mb_skip_run that reaches past the last macroblock of
the picture, whatever its length, skips the macroblocks up to the end of the
picture, which are kept, and the slice is flagged as MB_COUNT. After the last
macroblock of the picture a CAVLC P or B slice with more data reads one more
mb_skip_run, flagged as TRUNC or SYNTAX as below when that read fails and as
MB_COUNT otherwise. Any other slice with more data there is flagged as MB_COUNT
without reading further.

Under CABAC an error belongs to the macroblock whose syntax was being read, from
its mb_skip_flag up to and including its end_of_slice_flag. In an MBAFF pair
with a skipped top macroblock, the bottom macroblock's mb_skip_flag and
mb_field_decoding_flag are read before the top macroblock is complete. An error
in them belongs to the bottom macroblock, and the top macroblock is kept with
the inferred field decoding flag. An end_of_slice_flag equal to 1 is in place
when the stop bit has been read or lies in the byte that holds the next unread
bit, because encoders may pad the final code word up to that byte. Anywhere else
it is flagged as CABAC_TERM and its macroblock is concealed.

The decoding position of a picture is the first macroblock of the last slice
taken, or the macroblock after the last one decoded, whichever is later. It starts
at 0 and counts macroblocks, so in an MBAFF picture first_mb_in_slice counts
twice. A slice whose first macroblock lies below the decoding position, or outside
the picture, is dropped and flagged as SLICE_DROP. A first_mb_in_slice outside
the picture is flagged as soon as it is read and the rest of that header is not
parsed, so the slice gets SLICE_DROP and no other class and supplies no picture
fields. A slice that starts exactly at the decoding position is taken. A repeated slice is dropped this way once its
predecessor has decoded a macroblock. A slice taken and closed in its first
macroblock still moves the position, because its macroblocks up to the next slice
are concealed, so a later slice that starts below it is dropped. Macroblocks that
no slice covers, because a slice was lost or dropped, are concealed and flagged as
MB_COUNT.

A NAL unit runs from its start code prefix (0x000001) to the next byte-aligned
0x000000 or 0x000001 sequence or the end of the byte stream (ITU-T H.264,
Annex B.2). The zero bytes from there to the next start code prefix belong to no
NAL unit. Inside a NAL unit a 0x03 after two zero bytes is removed as an
emulation prevention byte.

Under CAVLC the decoder sees the 64 bits ahead of its position. An illegal code
in slice data is flagged as TRUNC when the bits it would take reach the
rbsp_stop_one_bit or pass those 64 bits, and as SYNTAX otherwise. An exp-Golomb
code is illegal with more than 16 leading zeros and would take 2n + 1 bits for n
leading zeros. A level_prefix is illegal above 32 and would take its zeros and
the bit after them. An unmatched coeff_token would take 16 bits (8 for chroma DC
and 6 for nC of 8 or more), an unmatched total_zeros 9 bits and an unmatched
run_before 11 bits. A run of zero bytes read as an exp-Golomb code of 32 or more
leading zeros, or as a level_prefix of 64 zeros, is therefore flagged as TRUNC,
and one read as coeff_token, total_zeros or run_before as SYNTAX. Under CABAC
zero bytes decode to bins like any other data, and the slice is closed by the
first error that follows. In a slice header an exp-Golomb code is illegal with
more than 31 leading zeros and is flagged as TRUNC only when the
rbsp_stop_one_bit lies within its first 33 bits, so a run of zero bytes there
gives SYNTAX. Any other header field that reads the rbsp_stop_one_bit or a later
bit fails the header with TRUNC, and the slice is not taken. An
abs_diff_pic_num_minus1 of MaxPicNum or more, or more
ref_pic_list_modification operations than active entries, fails the header
with SYNTAX (ITU-T H.264, clause 7.4.3.1). A modification that names a picture absent from the
DPB table inserts an entry without a picture and shifts the list as clause
8.2.4.3 gives.

A slice whose header fails to parse is dropped with the class of its error
(TRUNC, SYNTAX, SLICE_DROP or UNSUPPORTED). It is not counted in SLICE_COUNT,
and its macroblocks are concealed like those of a lost slice. The picture fields
of the status record (POC_TOP to MARKING and the MMCO entries) come from the
first slice header of the picture that parses in full, also when its slice is
then dropped below the decoding position. When the first header is damaged they
come from the next header that parses, and they are zero when none does. A
damaged header that still parses supplies whatever values it decoded.

A concealed macroblock copies the co-located pixels of the nearest reference
(smallest distance to the POC of the first slice header of the picture that
parses, or to 0 when none parses, ties to the lower slot) with zero motion and
no residual, and is deblocked as a skipped inter macroblock. Without any
reference it is mid-grey (128). A list entry without a picture is replaced by the
reference nearest to the POC of its own slice header, by the same rule, and
counts as a short-term reference with that picture's POC, also when the
picture is long-term. REF_MISSING is flagged for
every slice header that parses and has such an entry, also when its slice is
then dropped below the decoding position. A P or B slice without any reference picture is flagged
as REF_MISSING and closed at its first macroblock, so it is concealed up to the
next slice's first macroblock or the end of the picture, and it counts in
SLICE_COUNT. CONCEALED counts every concealed macroblock. Each picture
reports every class it saw in ERR_FLAGS, and ERR_COUNTc counts at least one
event for each picture that reports class c.

A concealed macroblock is deblocked with the QP of the last slice taken before
it in the picture, as that QP stood when the slice ended. This is the QPY of the
last macroblock decoded in that slice, or its SliceQPY when none was decoded, as
in a slice closed by an error in its first macroblock or after REF_MISSING.
After an I_PCM macroblock it is that macroblock's QPY, which equals its
QPY,PRED, and not the 0 with which the I_PCM macroblock itself is deblocked.
Macroblocks ahead of the first slice taken use pic_init_qp, 26 +
PIC_INIT_QP_MINUS26 of the parameter block, and otherwise belong to that slice
in deblocking, so under disable_deblocking_filter_idc 2 the edge between them
and its macroblocks is filtered. Macroblocks that no slice covers after a slice
taken belong to that slice in deblocking, with its filter parameters.
Dropped slices and slices whose header
failed are not taken and leave the QP as it was. The chroma QPs follow from
this QP as for any other macroblock (clause 8.7.2.2). The QP never depends on
an earlier picture or on the state before a reset.

An intra prediction mode may read neighbouring samples that the standard marks as
not available for intra prediction (clauses 8.3.1.2, 8.3.2.2, 8.3.3 and 8.3.4),
which only a stream that breaks the standard can do. Under constrained intra
prediction this happens, for example, beside an MBAFF pair of one intra and one
inter macroblock, and in a damaged slice whose first_mb_in_slice was changed,
where the modes were chosen for other neighbours. Such a macroblock is decoded
with the value 128 in place of every sample of a neighbouring edge that is not
wholly available, and it is not flagged. The edges are the left column, the top
row and the top-left sample of the block, and for Intra 16x16 and chroma of the
macroblock, where each half of the chroma left column counts as an edge of its
own. Unavailable top-right samples are replaced as the standard gives, by the last
top sample. The 8x8 reference filter (clause 8.3.2.2.1) leaves an unavailable edge
at 128. For an 8x8 block the top-right samples count as part of the top row, so
they are 128 as well when the top row is not available, even if the macroblock
above and to the right is. A 4x4 block without its top row still reads available
top-right samples.

Values pushed past the standard's ranges by corrupt but legal syntax are
saturated and flagged as RANGE. Stream reads past STREAM_LEN return zero and
flag TRUNC. Every picture completes, so a status record is written and the
interrupt raised for every descriptor whose fetch succeeded, and no write leaves
the current slot's buffers, the status record and the spill region.

An AXI error response is counted and flagged. The data of a read answered with
SLVERR or DECERR is used as returned, so byte stream, POC cycle table, reference
fill, co-located motion and spill reads go on with it. Only the set-up reads are
treated otherwise (sections 4.8 and 5.2). A status record write answered with an
error still completes its picture. The record cannot report its own write, so
RESULT and ERR_FLAGS hold only the picture's decoding, and PIC_ERROR stays clear
for a picture without other errors. The event is seen only in ERR_COUNT5. With
the B handshake in cycle P, the counter holds it from cycle P+3, together with
PIC_COUNT and in the cycle in which ``irq`` rises (section 4.9). An error
response to a status write that a soft reset abandons is counted as well.
