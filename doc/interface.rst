Irbid-LDPC interface specification
==================================

Irbid-LDPC is one clock domain with a register port, a memory port, an input stream, an output stream and an interrupt.
Software writes job descriptors into two submission rings in system memory, the bulk ring and the urgent ring, and rings a doorbell register.
The block fetches the descriptors, runs the jobs and writes exactly one completion record per job into the completion ring.
Urgent decode jobs can take their samples from the input stream instead of memory, and decoded symbols can leave on the output stream.

This document covers everything a testbench sees at the ports and registers.
The arithmetic, the row timing and the formats that the RTL shares with the bit-accurate model are in the microarchitecture specification (``doc/architecture.rst``), and we cite its sections by name.
Both builds have the same ports and the same register map.
They differ in the values of the BUILD, SIZES and LIMITS registers and in the code tables that a load accepts.

Ports
-----

Every port is sampled on the rising edge of ``i_clk``.
AXI signals follow the AXI4, AXI4-Lite and AXI4-Stream protocols, and only the points that the protocols leave open are stated here.

Clock, reset and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~

=========  =====  =====  ==========================================================
Port       Dir    Width  Meaning
=========  =====  =====  ==========================================================
i_clk      in     1      the only clock, 450 MHz in the reference flow
i_rst_n    in     1      synchronous reset, active low (see Reset)
o_irq      out    1      level interrupt, active high (see Interrupt)
=========  =====  =====  ==========================================================

Register port
~~~~~~~~~~~~~

An AXI4-Lite subordinate with 32-bit data and a 4 KB register window.

================  =====  =====  ================================================
Port              Dir    Width  Meaning
================  =====  =====  ================================================
s_axil_awvalid    in     1
s_axil_awready    out    1
s_axil_awaddr     in     12     byte address, bits [1:0] ignored
s_axil_awprot     in     3      ignored
s_axil_wvalid     in     1
s_axil_wready     out    1
s_axil_wdata      in     32
s_axil_wstrb      in     4      must be 4'hF (see Register access)
s_axil_bvalid     out    1
s_axil_bready     in     1
s_axil_bresp      out    2      OKAY, or SLVERR for a refused write
s_axil_arvalid    in     1
s_axil_arready    out    1
s_axil_araddr     in     12     byte address, bits [1:0] ignored
s_axil_arprot     in     3      ignored
s_axil_rvalid     out    1
s_axil_rready     in     1
s_axil_rdata      out    32
s_axil_rresp      out    2      always OKAY
================  =====  =====  ================================================

Memory port
~~~~~~~~~~~

An AXI4 manager with 128-bit data, 32-bit addresses and 4-bit IDs.
It carries descriptor fetches, samples, HARQ records, code table images, information symbols, outputs and completion records.

================  =====  =====  ================================================
Port              Dir    Width  Meaning
================  =====  =====  ================================================
m_axi_awvalid     out    1
m_axi_awready     in     1
m_axi_awid        out    4      always 0
m_axi_awaddr      out    32     aligned to 16 bytes
m_axi_awlen       out    8      0 to 15
m_axi_awsize      out    3      always 3'b100 (16 bytes)
m_axi_awburst     out    2      always INCR
m_axi_awlock      out    1      always 0
m_axi_awcache     out    4      always 4'b0011
m_axi_awprot      out    3      always 3'b000
m_axi_wvalid      out    1
m_axi_wready      in     1
m_axi_wdata       out    128
m_axi_wstrb       out    16     bytes outside the buffer are strobed off
m_axi_wlast       out    1
m_axi_bvalid      in     1
m_axi_bready      out    1
m_axi_bid         in     4
m_axi_bresp       in     2
m_axi_arvalid     out    1
m_axi_arready     in     1
m_axi_arid        out    4      read client, see the table below
m_axi_araddr      out    32     aligned to 16 bytes
m_axi_arlen       out    8      0 to 15
m_axi_arsize      out    3      always 3'b100 (16 bytes)
m_axi_arburst     out    2      always INCR
m_axi_arlock      out    1      always 0
m_axi_arcache     out    4      always 4'b0011
m_axi_arprot      out    3      always 3'b000
m_axi_rvalid      in     1
m_axi_rready      out    1
m_axi_rid         in     4
m_axi_rdata       in     128
m_axi_rresp       in     2
m_axi_rlast       in     1
================  =====  =====  ================================================

Bursts are INCR of at most 16 beats and never cross a 4 KB boundary.
Buffers can start and end at any byte.
Reads always fetch whole aligned 16-byte beats, and the bytes outside the buffer are discarded, so a read can touch up to 15 bytes on either side of a buffer.
Writes cover the same aligned beats with the bytes outside the buffer strobed off.

Each read client has its own ARID.

=====  ====================  ==========================================================
ARID   Client                Reads
=====  ====================  ==========================================================
0      descriptor fetch      bulk ring descriptors
1      code table            load job images
2      HARQ and sample read  samples and stored HARQ records of bulk decode jobs
3      encoder read          information symbols of encode jobs
4      urgent read           urgent ring descriptors, samples and stored HARQ records
=====  ====================  ==========================================================

At most 8 reads are outstanding at once, and at most 7 of them with an ARID other than 4, so one is always free for an urgent read.
Read data of different IDs can return in any order and can be interleaved beat by beat.
All writes use AWID 0, so their B responses return in order.
The block always accepts read data, keeps each burst in its own buffer slot and hands the data of one ARID to its clients in AR order.

A sample engine requests a combining job's stored HARQ record once the decoder core can take the job's columns, which is at dispatch unless both decision halves of its context still hold a job, so the record's data never waits in the read buffer for the core.

Input stream
~~~~~~~~~~~~

An AXI4-Stream subordinate that carries the samples of urgent decode jobs, one packet per job.

================  =====  =====  ================================================
Port              Dir    Width  Meaning
================  =====  =====  ================================================
s_axis_tvalid     in     1
s_axis_tready     out    1
s_axis_tdata      in     64     eight signed 8-bit samples, sample 0 in [7:0]
s_axis_tlast      in     1      last beat of the packet
s_axis_tid        in     8      tag of the job the packet belongs to
================  =====  =====  ================================================

TID must stay constant within a packet, and the block reads it on the first beat.

Output stream
~~~~~~~~~~~~~

An AXI4-Stream manager that carries the decoded information symbols of decode jobs whose output goes to the stream, one packet per job.

================  =====  =====  ================================================
Port              Dir    Width  Meaning
================  =====  =====  ================================================
m_axis_tvalid     out    1
m_axis_tready     in     1
m_axis_tdata      out    64     packed symbols, byte 0 in [7:0]
m_axis_tlast      out    1      last beat of the job's packet
m_axis_tid        out    8      the job's tag, constant within the packet
================  =====  =====  ================================================

Registers
---------

Register access
~~~~~~~~~~~~~~~

Every register is 32 bits wide at a 4-byte aligned offset.
The block takes a write in the cycle in which AW and W are both valid, applies it in the next cycle and raises BVALID in the cycle after that.
It takes the next write only in the cycle after the B handshake, so register writes are applied one at a time in the order they were accepted, and two doorbell writes never land in the same cycle.
A read is answered in the cycle after its AR handshake with the register values of the AR cycle, and the next read is taken in the cycle after the R handshake.

Reads of unmapped offsets return zero, and writes to them or to read-only registers are ignored, both with an OKAY response.
A write with WSTRB other than 4'hF, at any offset, is ignored, answered with SLVERR and sets ERR.BAD_ACCESS.
A write that the block refuses for a reason given below has no effect and is answered with SLVERR.
Reserved bits read as zero and are ignored on writes, and the checks below look only at the field's own bits.
For example, 0x1005 written to BULK_TAIL is taken as index 5, and 0x12 written to BULK_SIZE as size 2.

The access types are:

* RO, read only;
* RW, read and write;
* WO, write only, reads as zero;
* W1C, writing 1 to a bit clears it;
* CLR, read only, and any write clears the register to zero.

Register map
~~~~~~~~~~~~

===========  ==================  ======  ==============  =====================================================
Offset       Name                Access  Reset           Meaning
===========  ==================  ======  ==============  =====================================================
0x000        ID                  RO      0x43425249      block identifier
0x004        VERSION             RO      0x00010001      [31:16] major, [15:0] minor
0x008        BUILD               RO      see below       build capabilities
0x00C        SIZES               RO      see below       [15:0] N_MAX, [31:16] M_MAX
0x010        LIMITS              RO      see below       [15:0] E_MAX, [23:16] BANK_DEPTH, [31:24] HARQ processes
0x020        CTRL                RW      0x00000000      control
0x024        STATUS              RO      0x00000000      status
0x028        ERR                 W1C     0x00000000      sticky register port errors and the fatal cause
0x02C        TIMESTAMP           RO      0x00000000      free-running cycle counter, wraps at 2^32
0x030        SEQ                 RO      0x00000000      [15:0] last doorbell sequence number given
0x034        SLOTS               RO      0x00000000      [3:0] slot holds a valid table, [7:4] slot holds GF(256)
0x040        BULK_BASE           RW      0x00000000      bulk ring base, [31:6] used
0x044        BULK_SIZE           RW      0x00000000      [3:0] log2 of the bulk ring's entry count
0x048        BULK_HEAD           RO      0x00000000      [11:0] next bulk entry the block fetches
0x04C        BULK_TAIL           RW      0x00000000      [11:0] bulk doorbell, index after the last posted entry
0x050        BULK_LOAD           WO      n/a             [1:0] load doorbell, slot of the posted load job
0x060        URG_BASE            RW      0x00000000      urgent ring base, [31:6] used
0x064        URG_SIZE            RW      0x00000000      [3:0] log2 of the urgent ring's entry count
0x068        URG_HEAD            RO      0x00000000      [11:0] next urgent entry the block fetches
0x06C        URG_TAIL            RW      0x00000000      [11:0] urgent doorbell
0x080        CPL_BASE            RW      0x00000000      completion ring base, [31:5] used
0x084        CPL_SIZE            RW      0x00000000      [3:0] log2 of the completion ring's entry count
0x088        CPL_HEAD            RW      0x00000000      [11:0] next record software reads
0x08C        CPL_TAIL            RO      0x00000000      [11:0] next record the block writes
0x0A0        IRQ_THRESH          RW      0x00000000      [15:0] record count that raises the interrupt, 0 off
0x0A4        IRQ_TIMER           RW      0x00000000      cycles that raise the interrupt, 0 off
0x0A8        IRQ_COUNT           RO      0x00000000      [15:0] records written and not acknowledged
0x0AC        IRQ_ACK             WO      n/a             [15:0] number of records acknowledged
0x0C0        DROP_COUNT          CLR     0x00000000      input stream packets dropped
0x0C4        JOB_ERR_COUNT       CLR     0x00000000      jobs completed with a nonzero error code
0x0C8        RD_ERR_COUNT        CLR     0x00000000      read bursts with SLVERR or DECERR on any beat
0x0CC        WR_ERR_COUNT        CLR     0x00000000      B responses with SLVERR or DECERR
0x0D0        CUT_COUNT           CLR     0x00000000      decode jobs completed with the deadline cut
0x100+4p     HARQ_BASE[p]        RW      0x00000000      base of HARQ process p (0 to 15), [31:4] used
===========  ==================  ======  ==============  =====================================================

The ID value reads as the bytes "IRBC" in memory order.
VERSION reads 0x00010001, which is release 1.1, on both builds.
The counters saturate at 0xFFFFFFFF.
When a write clears a counter in the cycle in which it would count, the clear wins and that event is not counted.

BUILD, SIZES and LIMITS
~~~~~~~~~~~~~~~~~~~~~~~

=========  ================  ======================================  ========  ========
Register   Bits              Field                                   Small     Large
=========  ================  ======================================  ========  ========
BUILD      [3:0]             PIPES, row pipelines                    2         4
BUILD      [4]               GF(64) supported                        1         1
BUILD      [5]               GF(256) supported                       0         1
BUILD      [11:8]            DC_MAX, row weight                      6         8
BUILD      [15:12]           DV_MAX, column weight                   4         4
BUILD      [19:16]           BANKS, posterior banks                  6         8
BUILD      [23:20]           table slots                             4         4
BUILD      [27:24]           LOADS_MAX, pending loads                4         4
BUILD      [31:28]           STREAM_QUEUE, queued stream jobs        4         4
SIZES      [15:0]            N_MAX, symbols                          192       384
SIZES      [31:16]           M_MAX, check rows                       96        192
LIMITS     [15:0]            E_MAX, edges                            576       1536
LIMITS     [23:16]           BANK_DEPTH, addresses per bank          32        48
LIMITS     [31:24]           HARQ processes                          16        16
=========  ================  ======================================  ========  ========

BUILD reads 0x44464612 on the small build and 0x44484834 on the large build.
SIZES reads 0x006000C0 and 0x00C00180, and LIMITS reads 0x10200240 and 0x10300600.

CTRL, STATUS and ERR
~~~~~~~~~~~~~~~~~~~~

=========  =====  ============  ==========================================================================
Register   Bits   Field         Meaning
=========  =====  ============  ==========================================================================
CTRL       [0]    EN            1 lets the block fetch posted descriptors from both rings
STATUS     [0]    BUSY          a fetched job is not yet retired, an AXI transaction is outstanding, or a
                                packet is in progress on either stream
STATUS     [1]    FATAL         a completion record write failed, cleared only by reset
STATUS     [2]    CPL_FULL      a record is waiting for space in the completion ring
STATUS     [3]    STREAM_WAIT   a queued stream job is waiting for its packet
STATUS     [6:4]  LOADS         loads posted and not yet retired, 0 to 4
ERR        [0]    LOAD_REFUSED  BULK_LOAD refused because four loads are pending
ERR        [1]    RING_FULL     doorbell refused: bulk ring full, or 16 doorbells not yet requested
ERR        [2]    BAD_INDEX     a TAIL, CPL_HEAD, SIZE or BULK_LOAD write refused for a value out of range
                                or a ring not configured
ERR        [3]    CFG_BUSY      a BASE or SIZE write refused because CTRL.EN or STATUS.BUSY is 1
ERR        [4]    CPL_WRITE     SLVERR or DECERR on a completion record write
ERR        [5]    BAD_ACCESS    a write with a partial WSTRB
=========  =====  ============  ==========================================================================

Clearing CTRL.EN stops new descriptor fetches.
Jobs that were fetched run to completion, and the input stream keeps serving the stream jobs already queued.
Software takes the block to a quiet state by clearing CTRL.EN and waiting for STATUS.BUSY to read 0.
A queued stream job keeps BUSY at 1 until its packet has arrived or its deadline has passed.
When an ERR bit is cleared in the cycle in which it is set again, it stays set.

The timestamp counter reads 0 in the first cycle after reset and adds one every cycle.
Deadlines and the record timestamps use it, and times are compared modulo 2^32 (a is later than b when ``(a - b) mod 2^32`` is between 1 and 2^31 - 1).

Rings and doorbells
-------------------

Submission rings
~~~~~~~~~~~~~~~~

A submission ring has 2^SIZE entries of 64 bytes at BASE, for SIZE from 2 to 12.
Entry i is at ``BASE + 64 i``.
Software writes descriptors at TAIL and onwards, then writes the new TAIL value to the ring's doorbell.
The block fetches the entries from HEAD up to TAIL in order and advances HEAD once an entry has been read, after which software can reuse it.
At most 2^SIZE - 1 entries can be posted and not yet fetched, and software must keep to that, because the block cannot tell a full ring from an empty one.

The descriptors must be in memory before the doorbell write that posts them.
The block reads an entry only after its doorbell write has been accepted, and never reads an entry twice.

A write to BULK_TAIL or URG_TAIL is refused (SLVERR, ERR.BAD_INDEX) when the value is not below 2^SIZE or SIZE is 0.
A write of the current TAIL value is accepted and has no effect.

The bulk ring carries decode, encode and load jobs.
The urgent ring carries decode jobs only, and any other type on it completes with the JOB_TYPE error.

Completion ring
~~~~~~~~~~~~~~~

The completion ring has 2^CPL_SIZE entries of 32 bytes at CPL_BASE, for CPL_SIZE from 2 to 12.
The block writes each record at CPL_TAIL and advances CPL_TAIL once the record's B response has returned.
Software reads the records from CPL_HEAD up to CPL_TAIL and then writes the new CPL_HEAD.
The ring is full when ``(CPL_TAIL + 1) mod 2^CPL_SIZE = CPL_HEAD``.
A full ring holds back the next record (STATUS.CPL_FULL) until software advances CPL_HEAD.
No record is dropped, and jobs keep running until retirement backs up into their engines.
A CPL_HEAD write whose value is not below 2^CPL_SIZE is refused (SLVERR, ERR.BAD_INDEX).
Any other value is taken as written, without a check that it lies between the old CPL_HEAD and CPL_TAIL, and the full rule above then applies to the value written.

Configuration
~~~~~~~~~~~~~

The BASE and SIZE registers of the three rings can be written only while CTRL.EN and STATUS.BUSY are both 0.
At other times the write is refused (SLVERR, ERR.CFG_BUSY).
A SIZE write with a value other than 0 or 2 to 12 is refused (SLVERR, ERR.BAD_INDEX).
A write refused for both reasons sets ERR.CFG_BUSY alone.
An accepted BASE or SIZE write sets that ring's HEAD and TAIL to 0, and on a submission ring this drops the entries that were posted and not yet fetched, without a record.

Doorbell writes are accepted while CTRL.EN is 0.
The jobs they post are fetched once CTRL.EN is set.

Sequence numbers and table loads
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every accepted doorbell write that posts at least one entry gets the next value of a 16-bit sequence counter, starting at 1 after reset, and SEQ shows the last value given.
The jobs posted by one doorbell write share its number, and each job's record returns it.
Numbers are compared modulo 2^16.
Each ring keeps the numbers of at most 16 doorbell writes whose entries have not all been requested from memory yet.
A doorbell write leaves this log no later than the AR of its last entry's descriptor read.
A doorbell write that posts entries while 16 are kept is refused (SLVERR, ERR.RING_FULL) and posts nothing, so software writes it again later.
Holding the write instead could block the register port, and with it the CPL_HEAD write that frees the completion ring.

A load job is posted only through BULK_LOAD.
A write of slot t to BULK_LOAD posts exactly one bulk entry, the one at the current BULK_TAIL, and advances BULK_TAIL by one.
That entry must be a load job for slot t.
The write is refused (SLVERR) when BULK_SIZE is 0 (ERR.BAD_INDEX), else when four loads are pending (ERR.LOAD_REFUSED), else when the bulk ring is full, that is ``(BULK_TAIL + 1) mod 2^BULK_SIZE = BULK_HEAD``, or the doorbell log is full (ERR.RING_FULL).
Only the first of these reasons sets its ERR bit.
A write of BULK_BASE or BULK_SIZE, accepted only while the block is idle, drops every pending load, because none of them can have been fetched.
The block keeps each pending load's slot and sequence number on chip, so it knows of a load before it fetches its descriptor.
A load is pending from its BULK_LOAD write until its completion record has been written.

Slots 0 and 1 form bank 0 and slots 2 and 3 form bank 1.
A decode or encode job with sequence number s on slot t uses the table left by the last load of slot t numbered below s, or the table that was there before all of them.
No job ever uses a table written by a load numbered above its own.
This holds across the two rings and whatever the fetch timing, and it follows from three rules:

* a load starts only after every job on its bank with a smaller number has finished with the table;
* a job on the bank with a larger number is neither dispatched nor given stream samples until every pending load on the bank with a smaller number has finished;
* jobs on the other bank are not held, so later jobs on the other bank are dispatched past a job that a pending load holds, in either ring.

A job that would pass a held job with HARQ_EN on the same HARQ process, and has HARQ_EN itself, waits behind it, so a retransmission still combines with the write-back of the job before it.

Records still leave in each ring's order.
For example, software posts 30 bulk decodes on slot 0 (number 1), a load of slot 0 (number 2) and an urgent decode on slot 0 (number 3).
The urgent job waits for the load, although its descriptor is fetched long before the load's, and it decodes with the new table.
An urgent decode on slot 2 posted after it runs at once, past the held urgent job.

A load descriptor that arrives through BULK_TAIL, a BULK_LOAD entry that is a decode or encode job, and a BULK_LOAD entry that names another slot each complete with the LOAD_DOORBELL error and leave every slot unchanged.
A BULK_LOAD entry whose TYPE is not 1 to 3 completes with JOB_TYPE instead, because JOB_TYPE is checked first (see Errors).
Either way the pending load retires with that record.
A refused BULK_LOAD write posts nothing, so software writes it again after one of the pending loads has retired.

Descriptors
-----------

A descriptor is 64 bytes, sixteen 32-bit little-endian words.
Word 0 gives the job type, and the meaning of the other words depends on it.
Fields that a type does not use, and words 7 to 15, should be written as zero and are ignored.

=====  =======  ==============  ========  ================================================================
Word   Bits     Field           Used by   Meaning
=====  =======  ==============  ========  ================================================================
0      [3:0]    TYPE            all       1 decode, 2 encode, 3 load, other values invalid
0      [5:4]    SLOT            all       code table slot, 0 to 3
0      [15:8]   TAG             all       job tag, matched against TID and returned in the record
0      [16]     SRC_STREAM      decode    1 samples from the input stream, 0 from memory
0      [17]     DST_STREAM      decode    1 symbols to the output stream, 0 to memory
0      [18]     HARQ_EN         decode    write the combined samples back to HARQ process HARQ_PROC
0      [19]     HARQ_COMBINE    decode    start from the stored record of HARQ_PROC, needs HARQ_EN
0      [23:20]  HARQ_PROC       decode    HARQ process, 0 to 15
0      [29:24]  MAX_ITER        decode    maximum iterations, 1 to 63
0      [31:30]  RV              dec, enc  redundancy version, 0 to 3
1      [15:0]   S               dec, enc  shortened information symbols, 0 to K - 1
1      [31:16]  PN              dec, enc  punctured parity symbols, 0 to M - 1
2      [15:0]   E               dec, enc  transmitted symbols, 1 to 65535
2      [17:16]  MOD             decode    modulation: 0 BPSK, 1 16-QAM, 2 64-QAM, 3 reserved
3      [31:0]   DEADLINE        decode    absolute timestamp of the deadline, 0 for none
4      [31:0]   SRC_ADDR        all       samples (decode), information symbols (encode), image (load)
5      [31:0]   SRC_LEN         all       length in bytes of the buffer at SRC_ADDR
6      [31:0]   DST_ADDR        dec, enc  decoded symbols (decode), encoded bits (encode)
=====  =======  ==============  ========  ================================================================

A decode job from the stream ignores SRC_ADDR and SRC_LEN, and a decode job to the stream ignores DST_ADDR.
Rate matching with S, PN, RV and E follows the microarchitecture specification, Rate matching, for both the encoder and the decoder.
The buffer lengths that each type expects are in Data formats.

Completion records
------------------

A record is 32 bytes, eight 32-bit little-endian words.
A job that ends with an error writes no further output after the error, and every field of its record other than word 0, ERROR, DETAIL, the timestamps and SEQ is zero.
A WRITE error on the output itself leaves part of the output written, and a failed HARQ write-back leaves the whole output written (see below).

=====  =======  ==============  ================================================================================
Word   Bits     Field           Meaning
=====  =======  ==============  ================================================================================
0      [3:0]    TYPE            the descriptor's TYPE
0      [5:4]    SLOT            the descriptor's SLOT
0      [6]      QUEUE           0 bulk ring, 1 urgent ring
0      [15:8]   TAG             the descriptor's TAG
0      [27:16]  INDEX           the job's entry index in its ring
1      [0]      CONVERGED       the decoder stopped on a zero syndrome
1      [1]      DEADLINE_CUT    the decoder stopped because the next iteration would pass the deadline
1      [15:8]   ITERATIONS      iterations used, 0 to 63
1      [23:16]  ERROR           error code, 0 for none
1      [31:24]  DETAIL          error detail or table validation sub-code
2      [15:0]   ROWS            row write-backs kept, over all iterations
2      [31:16]  SYND_WEIGHT     final syndrome weight, the number of unsatisfied rows
3      [31:0]   START_TS        first row issue (decode), the engine's first read request to the DMA
                                (encode, load), at least two cycles before that read's AR handshake
4      [31:0]   STOP_TS         last kept row write-back (decode), last engine cycle (encode, load)
5      [31:0]   END_TS          end of the output (see below), or the end of a job without output
6      [15:0]   SEQ             sequence number of the doorbell that posted the job
=====  =======  ==============  ================================================================================

TYPE, SLOT and TAG are zero when the descriptor read failed.
END_TS is the cycle in which the last output beat is accepted on the output stream, or, for output to memory, the cycle after the handshake of the last B response of the output's writes, when the data is known to be in memory.
A job that fails before any engine runs (a descriptor READ error, JOB_TYPE, LOAD_DOORBELL, SLOT_INVALID), an encode job that fails its FIELD or LENGTH check, and a decode job that fails in the sample stage before decoding, has START_TS, STOP_TS and END_TS all equal to the cycle in which the block found the error.
A stream job that ends with MISSING_PACKET has all three equal to the cycle in which it ends, which Stream jobs gives.
A stream job that fails in the sample stage ends once the rest of its packet has been consumed, so its three timestamps are two cycles after that packet's TLAST handshake rather than at the error.
When TLAST itself is the error (STREAM_LENGTH with DETAIL 1), the sample words that irb_harq has already formed, at most four, are still written into the decoder core's sample buffer before the job ends, and the timestamps come two to eight cycles after the TLAST handshake while that buffer takes a word every cycle.
``dv/tests/top/test_stream_timing.py`` checks both cases (sample_stage_failure_timestamps and short_packet_timestamps).
A decode job whose HARQ write-back fails (WRITE with DETAIL 2) has already decoded, so its output is written and its record reports the write error.
Descriptors are fetched as their first 32 bytes, because words 7 to 15 are ignored.
While CPL_SIZE is 0 the completion ring counts as full and records wait (STATUS.CPL_FULL).
ITERATIONS counts as the microarchitecture specification, Layered decoding, stop rule and status, defines.
ITERATIONS includes an iteration that the deadline cut part way through while the job was suspended.
ROWS is ``(ITERATIONS - 1) M + r + 1`` for a job that converged at the row in position r, and for a job cut part way through an iteration, where r is the position of its last row written back.
For any other job ROWS is ``ITERATIONS x M``.
CONVERGED is 1 only with SYND_WEIGHT 0.
A decode job cut before its first iteration has ITERATIONS 0, ROWS 0, CONVERGED 0, the weight of the channel hard decisions, and its START_TS and STOP_TS are the cycle of the cut.
Encode and load jobs have words 1 and 2 zero except ERROR and DETAIL.
Bits not listed, and word 7, are zero.

Data formats
------------

Samples
  A decode job takes ``E D`` signed 8-bit samples, one byte each, where D is the number of samples per symbol.

  ========  ===  =============  ==============  =================
  MOD       b    Unit A_b       D for GF(64)    D for GF(256)
  ========  ===  =============  ==============  =================
  BPSK      1    32             6               8
  16-QAM    2    24             3               4
  64-QAM    3    12             2               (FIELD error)
  ========  ===  =============  ==============  =================

  Sample ``t D + d`` is dimension d of transmitted symbol t, as in the microarchitecture specification, Rate matching.
  Dimension d carries code bits ``d b`` to ``d b + b - 1`` of the symbol, where code bit i is bit i of the symbol's value.
  The transmitter forms the label ``g = sum over j of (code bit d b + j) 2^j``, takes the level L with ``L XOR (L >> 1) = g`` and sends ``(2 L - 2^b + 1) A_b`` plus noise, rounded and saturated to -128 to 127.
  For BPSK this is -32 for bit 0 and +32 for bit 1.
  For 16-QAM the bits 1 and 1 of a dimension (g = 3) give L = 2 and the sample +24, and g = 2 gives L = 3 and +72.
  How consecutive dimensions pair up as I and Q is the transmitter's choice and does not matter to the block.
  From memory, SRC_LEN must be exactly ``E D``.
  On the input stream the packet has ``ceil(E D / 8)`` beats, sample 8b + j in bits [8j+7:8j] of beat b, and the bytes after the last sample are ignored.
  A stream job that fails its FIELD check, MOD 3 included, has no packet length and consumes its packet through TLAST, whatever its length.

Information symbols
  The information symbols that are not shortened, columns 0 to K - S - 1, are packed m bits each, least significant bit first.
  Bit i of symbol j is bit ``j m + i`` of the packed stream, and byte b holds bits 8b to 8b + 7 with bit 8b in its bit 0.
  The packed stream has ``ceil((K - S) m / 8)`` bytes, and the unused bits of the last byte are zero.
  A decode job writes it to DST_ADDR in 128-bit beats, leaving the bytes after it unwritten, or sends it as one output stream packet of ``ceil((K - S) m / 64)`` beats, in which the bytes after the last one are zero.
  An encode job reads the same format from SRC_ADDR, and SRC_LEN must equal its byte count.
  The encoder ignores the unused bits of the last byte.

Encoded bits
  An encode job writes the ``E m`` rate-matched bits, packed least significant bit first into ``ceil(E m / 8)`` bytes at DST_ADDR.
  The unused bits of the last byte are zero, and the bytes after it are not written.

HARQ processes
  Process p holds one record per column, N records at HARQ_BASE[p] in column order.
  A record is 8 bytes for GF(64) and 16 bytes for GF(256), with the layout of the microarchitecture specification, Rate matching.
  A job with HARQ_EN writes all N records back after de-rate-matching, and a job with HARQ_COMBINE reads all N first.
  A QAM record holds the sum of dimension d in bits ``12 d + 11`` to ``12 d`` and the count where BPSK has it.

  Each process also has a modulation state on chip, which is unknown after reset and after every accepted write of its HARQ_BASE.
  A decode job with HARQ_EN whose write-back completes without error sets it to the job's MOD, and a write-back that fails (WRITE with DETAIL 2) sets it unknown.
  A job that ends before its write-back leaves it unchanged.
  A job with HARQ_COMBINE whose process state is a known modulation other than its own MOD fails with FIELD (DETAIL 9) before any read.
  Against an unknown state it combines, and software answers for the match, as it does for the shortening.
  When a HARQ_BASE write and a write-back end meet in one cycle, the state is unknown afterwards.

Code tables
  A load job reads the image format of the microarchitecture specification, Code table image, and SRC_LEN gives its length (see Table loading).

Table loading
-------------

A load job reads the whole image from SRC_ADDR and validates it before the slot becomes valid again.
No read is requested past SRC_LEN, and a load whose SRC_LEN is below 4 reads nothing and fails with WORD_COUNT.
The slot is invalid from the start of the load, and a load that fails for any reason leaves it invalid.
The other slots are not touched.
A decode or encode job that names an invalid slot completes with the SLOT_INVALID error.
After reset every slot is invalid.

The header rules are checked first, in sub-code order, and the first one broken is reported without reading the row records.
When the header passes, the row records are read and every remaining rule is checked.
When more than one of them is broken, which of their sub-codes is reported is free.
The loader's capacity is ``8 + N_MAX + M_MAX + E_MAX`` words, which is 872 on the small build and 2,120 on the large build.

========  ===============  =================================================================================
Sub-code  Name             The load fails when
========  ===============  =================================================================================
0x01      MAGIC            word 0 is not 0x31425249
0x02      WORD_COUNT       SRC_LEN is below 32 or not a multiple of 16, word 5 is not SRC_LEN / 4, or word 5
                           exceeds the capacity
0x03      FIELD            the field is not supported by the build (GF(256) on the small build)
0x04      N_RANGE          N is below 2 or above N_MAX
0x05      M_RANGE          M is 0, above M_MAX or above N / 2
0x06      K_VALUE          K is not N - M
0x07      DC_MAX           the header's dc_max is outside 3 to DC_MAX
0x08      DV_MAX           the header's column weight is outside 1 to DV_MAX
0x09      PARAMS           p is outside 1 to the field's value width (9 bits for GF(64), 10 for GF(256)),
                           a dmax is outside 1 to 145, ``2^p - 1`` is not below ``32 dmax`` for a dmax, or
                           s is above 32
0x10      ROW_WEIGHT       a row's weight is outside 3 to the header's dc_max
0x11      COLUMN           an edge names a column at or above N, or a row names one column twice
0x12      COL_WEIGHT       a column has more edges than the header's column weight
0x13      BANK             a column's bank is not below BANKS
0x14      ADDRESS          a column's address is not below BANK_DEPTH
0x15      BANK_ADDR        two columns have the same bank and address
0x16      ROW_BANK         two columns of one row are in the same bank
0x17      ROW_ORDER        the natural row indices are not a permutation of 0 to M - 1
0x18      STAIRCASE        the row with natural index r lacks column K + r, lacks column K + r - 1 for r of
                           1 or more, or has any other column at or above K
0x19      INVERSE          an h is 0 or not below q, or an h x h^-1 is not 1
0x1A      LENGTH           word 5 is not ``8 + N + M + (total edges)`` rounded up to a multiple of four
========  ===============  =================================================================================

The PARAMS rules apply to each of the three dmax values, BPSK's in word 1 and the 16-QAM and 64-QAM values in word 6, where 0 stands for BPSK's value (microarchitecture specification, Code table image).
They keep the k-fold clipping distance within 25 bits for k up to 15 and the reciprocal within 19 bits for every modulation (microarchitecture specification, Channel lists and Symbol-level demapping).
For example, a table with p = 8 passes with a dmax of 8 (255 is below 256) and fails with 7, and one with p = 9 passes with 16 and fails with 15.
The edge total needs no rule of its own, because M_MAX x DC_MAX equals E_MAX on both builds.

Errors
------

A job's error code goes into its record, and JOB_ERR_COUNT counts it.
Before a job reads anything other than its descriptor, it is checked for JOB_TYPE, LOAD_DOORBELL, SLOT_INVALID, FIELD and LENGTH errors, in that order, and the first failure is reported.
JOB_TYPE and LOAD_DOORBELL are checked when the descriptor arrives and the others at the dispatch, so a decode job whose deadline passes before its dispatch ends with DEADLINE_PASSED even when it names an invalid slot or has a bad field.
Within FIELD and LENGTH the lowest DETAIL broken is reported.

======  ===============  =================================================================================
Code    Name             Cause and DETAIL
======  ===============  =================================================================================
0x00    NONE
0x01    READ             SLVERR or DECERR on a read of the job, DETAIL 1 descriptor, 2 image, 3 samples,
                         4 HARQ records, 5 information symbols
0x02    WRITE            SLVERR or DECERR on a write of the job, DETAIL 1 output, 2 HARQ records
0x03    JOB_TYPE         TYPE is not 1 to 3, or is not 1 on the urgent ring (DETAIL is TYPE)
0x04    LOAD_DOORBELL    1 load posted through BULK_TAIL, 2 BULK_LOAD entry is not a load, 3 BULK_LOAD
                         entry names another slot
0x05    SLOT_INVALID     the slot holds no valid table (DETAIL is the slot)
0x06    FIELD            1 S not below K, 2 PN not below M, 3 E is 0, 4 MAX_ITER is 0, 5 HARQ_COMBINE
                         without HARQ_EN, 6 SRC_STREAM on the bulk ring, 7 DST_STREAM on an encode job,
                         8 MOD is 3, or 2 on a GF(256) table, 9 HARQ_COMBINE on a process whose
                         modulation state is known and differs from MOD
0x07    LENGTH           1 SRC_LEN is not ``E D`` (decode from memory), 2 SRC_LEN is not the packed
                         information byte count (encode)
0x08    TABLE            the image failed validation (DETAIL is the sub-code)
0x09    STREAM_LENGTH    1 TLAST came before beat ``ceil(E D / 8)``, 2 that beat came without TLAST
0x0A    MISSING_PACKET   1 a later stream job's packet arrived first, 2 the deadline passed before the
                         packet's last beat
0x0B    DEADLINE_PASSED  1 the deadline was reached while the decode job waited for its dispatch, 2 it was
                         reached after the dispatch and before the decoder core's go for the job
======  ===============  =================================================================================

A job with an AXI error ends after all of its outstanding transfers have returned, and the engine then moves to the next job.
A job that reads a stored HARQ process and fails before its write-back leaves the process unchanged.
After a WRITE error with DETAIL 2 the process contents are undefined, and its next job should not combine.

An error on a completion record write is fatal.
It sets ERR.CPL_WRITE and STATUS.FATAL and raises o_irq.
From then on the block fetches no descriptor, dispatches no job, writes no record and accepts no stream beat, and only a reset clears the state.

Where requests meet
-------------------

Records of the two rings
  Each ring's records are written in that ring's order, whatever order its jobs finish in.
  A finished job waits for the older jobs of its own ring and never for the other ring.
  Between the rings the order is free.
  When records of both rings are ready in one cycle, the urgent one is written first.

Two jobs on one HARQ process
  A process is locked from the dispatch of a job with HARQ_EN that names it until the B response of the last write of that job's write-back, or until the job ends without a write-back.
  A later job with HARQ_EN on a locked process, from either ring, waits before it reads the process or accepts stream samples, and its ring waits behind it.
  So a retransmission always combines with the previous job's write-back, even when it is queued right behind that job.
  An urgent job held by the lock is not covered by the latency bound.
  HARQ_BASE[p] is read at dispatch, so a write to it while p is locked applies from the next job on p.

Table loads and jobs
  The sequence rule in Sequence numbers and table loads decides which table every job uses.
  The block has one table loader, so loads run one at a time.
  Loads of one bank run in sequence order, and a load held by older jobs of its bank can be passed by a later load of the other bank.

Sample loading
  Each context loads the samples of one decode job at a time.
  The next decode job of a ring is dispatched once the previous one has finished its sample stage, including its HARQ write-back, and has been handed to the decoder or ended.
  When decode jobs of both rings are ready for irb_harq in the same cycle, the urgent one is dispatched and the bulk one waits until irb_harq has taken it.
  The urgent ring dispatches its jobs in ring order, except that a job held by a pending load is passed as Sequence numbers and table loads describes.
  The bulk ring does the same and also passes a load that waits for older jobs of its bank.
  A job that waits for its engine (the table loader, the encoder or its context's sample stage) holds the later jobs of its ring.
  A stream job that waits for its packet, and a job that waits for the HARQ lock or for context 1, holds the urgent jobs behind it.

Urgent and bulk decoding
  An urgent job is ready when all its samples are in the block and its stored HARQ record, if any, has been read.
  The urgent job starts at once, and its first row issues at the first row slot after the job's start latency (microarchitecture specification, Scheduler, Channel list preparation).
  No bulk row issues after that row until the bulk job resumes (see Preemption by flush).
  The bulk job resumes at its oldest row that had not written back once no urgent job is ready or decoding.
  Its decisions, iterations, syndrome weight and status are exactly those it would have had alone, except where its deadline cuts it.
  The next bulk job starts when the current one has drained.

Deadlines of waiting jobs
  A decode job that has been fetched and waits for its dispatch, behind the previous job of its ring, a busy sample stage of its context, the HARQ lock or a pending load, is checked every cycle.
  In the first cycle in which its deadline is not later than the timestamp counter, it ends with DEADLINE_PASSED (DETAIL 1) without reading anything, and its START_TS, STOP_TS and END_TS are that cycle.
  Every waiting job of both rings is checked, not only the oldest, so a job held by a pending load or by the HARQ lock ends at its deadline and the jobs behind it no longer wait for it.
  A job is dispatched only in a cycle before its deadline, so a job whose deadline is reached in the cycle in which it would have been dispatched ends instead.
  A fetched job is first checked in the second cycle after irb_host has taken its descriptor from the read buffer, which is eight cycles after its last read beat when no other read data waits to be handed over, and a job whose deadline is not later than that cycle ends in it.

  A dispatched decode job from memory is checked every cycle in the same way until the decoder core has its go, that is, while it reads its samples and stored HARQ record and while it waits for the core.
  It waits for the core because it is dispatched once the previous job of its context has its samples in, and the core takes it only when that job is done.
  At its deadline it ends with DEADLINE_PASSED (DETAIL 2), its timestamps again at that cycle, and it is not decoded and writes no output.
  When the core has already taken the job, the job is withdrawn from the core as a job that fails in its sample stage is (microarchitecture specification, Scheduler, Urgent start path).
  The core takes a job and gives it its go only in cycles before its deadline, so a job whose deadline falls in the cycle after its dispatch ends with DETAIL 2 although its context was free.
  When the deadline comes before the job's samples are all in, its sample stage stops there.
  No further read request is made for it, the beats still due on a request already made are taken and dropped, and no HARQ record is written back, so the stored process keeps its earlier contents.
  A stored-record read that was already requested is still taken in full.
  The HARQ lock is freed once the last of those beats is in.
  A failure of the sample stage reported before the deadline ends the job as usual, and one in the beats dropped after it is not reported.
  When the samples are in and the job only waits for the core, a job with HARQ_EN still writes its combined record back and keeps the HARQ lock until the last B response of that write-back, so a retransmission combines with these samples.
  For example, bulk job B with deadline 5,000 is dispatched in cycle 3,100 behind bulk job A, which decodes until cycle 6,200. B reads its samples and ends in cycle 5,000 with DETAIL 2, and its record is written after A's.
  A job whose go comes before its deadline is under the core's rules below.

  An urgent stream job ends with MISSING_PACKET instead as long as its last beat is not in (see Stream jobs).
  From the cycle after its last beat is accepted until the core has its go, it is checked in the same way as a memory job that waits for the core, and at its deadline it ends with DEADLINE_PASSED (DETAIL 2).
  Its samples are all in with its last beat, so a stream job with HARQ_EN still writes its combined record back.
  A last beat can still be accepted when the counter reads the deadline D or D + 1 (see Stream jobs), and the job then ends in the cycle after that beat.
  For example, the core's go of a stream job comes eight or nine cycles after its last beat when nothing stalls (microarchitecture specification, Scheduler, Urgent start path).
  A job with deadline 8,000 whose last beat is accepted in cycle 7,995 would have its go in cycle 8,003 or 8,004, so it ends in cycle 8,000 with DETAIL 2 instead and is not decoded.
  JOB_ERR_COUNT counts both DETAIL values, and CUT_COUNT counts neither.

  A decode job whose samples are in and that the core has taken, and that waits to start or is suspended, is checked every cycle.
  It stops with the deadline cut as soon as the planned last write-back of the rest of its current iteration would be later than its deadline.
  An iteration starts only when its planned last write-back is not later than the deadline.

Memory writes
  Writes leave from an urgent queue and a bulk queue, each in its own order.
  The urgent queue carries the outputs and HARQ write-backs of urgent jobs and the completion records of both rings.
  The bulk queue carries the outputs and HARQ write-backs of bulk decode jobs and the encoded bits of encode jobs.
  At every burst boundary an urgent burst that is ready goes first, and a burst's address is issued only when all its data is ready, so urgent data waits at most one bulk burst.
  The order between the queues is otherwise free.
  A job's record is written only after the B responses of all its data writes.
  When two jobs in flight write overlapping memory, the result is free.

Memory reads
  When an ARID 4 read and other reads are ready in the same cycle, the ARID 4 read is issued first, so an urgent descriptor fetch goes ahead of a bulk one.
  The other clients take turns, and beyond these two rules the order between read clients is free.

Output stream
  A packet, once started, runs to TLAST.
  At every packet boundary a ready urgent packet goes first.
  Packets of one ring leave in the order in which the ring's jobs are dispatched, which is the ring's order except where a job passes one held by a pending load (see Sequence numbers and table loads).

Register port
  A write accepted in cycle t takes effect at the end of cycle t + 1, so a read accepted in cycle t or t + 1 returns the old value.
  A write to IRQ_ACK or CPL_HEAD in the cycle in which a record is written takes effect together with it.

Register writes during jobs
  BASE and SIZE writes are refused while a job is in the block (see Configuration), clearing CTRL.EN only stops further fetches, and a job reads HARQ_BASE at its dispatch (see Two jobs on one HARQ process).
  A write to IRQ_THRESH or IRQ_TIMER applies at once, to the records already counted too, so a write accepted in cycle t that lowers IRQ_THRESH to IRQ_COUNT or below raises o_irq in cycle t + 3.

Doorbell during reset
  The register port accepts nothing while i_rst_n is low, so no doorbell can land during reset.
  A write that the manager still holds when reset ends is accepted afterwards against the reset register map, in which every ring has SIZE 0, so a doorbell write is refused with ERR.BAD_INDEX until software configures the rings again.

Preemption by flush
-------------------

Only one job's rows are ever in the row pipelines.
When an urgent job gets its go while a bulk job decodes, the block drops every bulk row that has not written back, in every stage at once, so the urgent job starts on empty pipelines whatever the field and row weight of the bulk job.
A dropped row has changed nothing, and the bulk job later resumes at its oldest dropped row, which may lie in the previous iteration, so its decisions, iterations, syndrome weight, status and kept-row count are exactly those it has alone.
The price is the replay of the dropped rows, less than one row latency of the bulk job plus its start latency per preemption (microarchitecture specification, Scheduler, Flush).
A bulk job that is preempted again before its oldest dropped row has written back makes no progress, which happens when urgent jobs start less than ``START_LAT + L_row - 2`` cycles after the bulk job resumes.

The rows behind a converging row are dropped in the same way, four cycles after its write-back (the job's STOP_TS), so the next job of either context can launch from six cycles after that STOP_TS without waiting for them.
For example, on the large build a GF(64) urgent job with row weight 4 that starts behind a GF(256) bulk job with row weight 8 finds the bulk rows dropped three cycles after its go and issues its first row 39 cycles after its go, as it would on an idle decoder.

Stream jobs
-----------

A stream job is an urgent decode job with SRC_STREAM set.
Once fetched, it enters the stream queue, which holds up to four stream jobs in urgent ring order.
A job leaves the queue when its packet starts or when it ends.
The urgent ring is not fetched further while the queue, counted together with the urgent descriptors still being read, holds four jobs.

A packet is matched at its first beat.
The first beat is matched only when the stream queue is not empty and one of these holds:

* the urgent ring's descriptors have all been fetched up to URG_TAIL;
* the queue is full;
* eight urgent jobs are fetched and not yet retired;
* CTRL.EN is 0 and no urgent descriptor read is in flight.

Eight is as many urgent jobs as the block holds, and without the third condition a stream job at the head of a full urgent ring could never get its packet.
Without the last one, a queued stream job behind urgent descriptors that are posted but not fetched when software clears CTRL.EN could never get its packet, and STATUS.BUSY would stay at 1.
A packet for a job that has not been fetched then matches no queued job and is dropped.
The packet's TID is compared with the tags of the queued jobs, oldest first.

* When the oldest queued job matches, the packet is its packet.
* When a later queued job matches first, every queued job ahead of it ends with MISSING_PACKET (DETAIL 1), and the packet belongs to the matching job.
* When no queued job matches, the packet is dropped through TLAST and DROP_COUNT adds one.

The block looks at a packet's first beat with TREADY low and raises TREADY for a dropped packet in the next cycle, whatever the queued jobs are waiting for, and the sample engine sees the beats of a packet only after the packet has been matched to its job and the job dispatched.
So a stale packet, such as the rest of a packet cut off by a reset, is dropped even while the oldest queued job waits for a sample buffer half, and it never blocks or feeds that job.

A packet that belongs to a job is accepted once its job can take samples, that is, once the job's bank has no earlier pending load, its HARQ process is not locked, its stored HARQ record has been read and a half of context 1's sample buffer is free.
Until then TREADY stays low.
The beats then flow, except the last beat, which is held with TREADY low while context 1 has a job decoding.
The last beat is accepted when context 1 can start the packet's job at once, so the job's first row issues within 64 cycles of its last beat.

A stream job that ends early, for example by a HARQ read error, still consumes the rest of its packet through TLAST, and those beats are not counted as a drop.
A stream job with deadline D whose last beat has not been accepted by the cycle in which the timestamp counter reads D + 1 ends with MISSING_PACKET (DETAIL 2).
When its packet has been matched to it, the rest of the packet is consumed in the same way and is not counted as a drop either.
A job that is still in the stream queue, or whose packet has been matched to it before its dispatch, ends in the cycle in which the counter reads D + 2.
A dispatched job is ended by its sample engine, which first finishes the stored HARQ record read of a combining job and lets the samples it has already formed pass to the decoder core.
It ends at the earliest when the counter reads D + 5, and it does not wait for the rest of its packet, which is consumed afterwards.
Once its last beat is in by D + 1, a stream job no longer ends with MISSING_PACKET.
Until the decoder core has its go, it ends at its deadline with DEADLINE_PASSED (DETAIL 2), and from its go the core's deadline rules apply (see Deadlines of waiting jobs).
A packet that arrives after its job has ended, including one whose job ended in the stream queue at its deadline, matches no queued job, is dropped and adds one to DROP_COUNT.
Tags need only be unique among the queued stream jobs, and when two match, the older one takes the packet.

While no stream job is queued, TREADY is low.
A source that was cut off by a reset in mid-packet sends the rest of that packet with its old tag afterwards, and this packet is dropped unless software has reused the tag for a new job.

Interrupt
---------

o_irq is a registered level output.
With U the value of IRQ_COUNT and A an age counter, it is high in the cycle after any of these holds:

* STATUS.FATAL is 1;
* IRQ_THRESH is not 0 and U is at least IRQ_THRESH;
* IRQ_TIMER is not 0 and A is at least IRQ_TIMER.

CPL_TAIL advances and U adds one two cycles after the handshake of the record's B response.
With that handshake in cycle t, a read of CPL_TAIL or IRQ_COUNT accepted in cycle t + 1 returns the old value, and one accepted in cycle t + 2 returns the new one.
A write of n to IRQ_ACK subtracts n from U, or clears U when n is larger.
A counts cycles while U is above 0, and it is cleared while U is 0 and by every IRQ_ACK write.
U holds at 0xFFFF and A at 2^32 - 1 instead of wrapping.
A record that arrives in the cycle of an IRQ_ACK write is counted before n is subtracted.
For example, with IRQ_THRESH 8 and IRQ_TIMER 2,000, o_irq rises after the eighth record, or 2,000 cycles after the first record when fewer than eight arrive.
Acknowledging some records restarts the timer for the rest.

Latency
-------

The latency targets of the requirements are measured at the ports with the timestamps of the record, for an urgent decode job that is held neither by the HARQ lock nor by a pending load, and with AWREADY, WREADY and TREADY not held low by the environment.

* A stream job's first row issues within 64 cycles of the acceptance of its last input beat (START_TS).
* A job with samples in memory starts within 64 cycles of the later of its last sample read beat and the stop of the previous urgent job.
* Its last output beat leaves within 64 cycles of its stop (END_TS - STOP_TS).
* When the deadline ends a job whose last input beat was in before the deadline, by the deadline cut or with DEADLINE_PASSED, STOP_TS is not later than the deadline.

From the cycle the last beat of an urgent packet is first offered to the cycle its last output beat is accepted, a job of I iterations takes at most

``T = Q + 64 + C_1 + (I - 1) C + L_row + 64``

cycles, where C is the iteration cost of the code on the build, C_1 is the cost of the first iteration, which always starts on empty pipelines (see Preemption by flush), L_row is the job's own row latency and Q is the time the last beat was held while context 1 decoded the previous urgent job.
Q is at most the rest of that job's decoding up to its stop.
For the ten-iteration C64[142,71] urgent frame on the small build, with C = 720, L_row within its 110-cycle budget, C_1 = C and Q = 0, the bound is 64 + 10 x 720 + 110 + 64 = 7,438 cycles.
The README states the measured C_1 for each code and build, and the queueing time Q, with the make target that measured them.

Reset
-----

The block has one clock and one reset, so a reset always resets the whole block.
i_rst_n is synchronous, and it also gates every ready and valid output.
While i_rst_n is low, s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid, s_axil_rvalid, m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, m_axi_bready, m_axi_rready, s_axis_tready, m_axis_tvalid and o_irq are low, so no transfer completes on any port at a clock edge at which i_rst_n is low.
Reset must be held low for at least one rising edge of i_clk.

Reset abandons every job, fetched or posted, without a record, and every outstanding AXI transaction and stream packet.
Every register returns to its reset value, including the ring indices, the sequence counter, the HARQ bases and the counters, and every table slot becomes invalid.
The pending loads, the HARQ locks and the stream queue are cleared.

In the first cycle with i_rst_n high the register port can accept an access, and a read returns the reset value.
The memory port issues nothing until CTRL.EN is set and a doorbell posts a job.
TREADY on the input stream stays low until a stream job is queued.

AXI requires a manager and a subordinate to be reset together, so the interconnect and the stream partners should be reset with the block.
When the block is reset alone, the effects at the ports are these:

* an AXI4-Lite access in progress gets no response;
* a write burst in progress is cut short without WLAST;
* BREADY and RREADY are high after reset, and responses to requests issued before reset are discarded, but one that arrives after the block has issued a new request with the same ID is taken for the new request;
* an output packet in progress ends without TLAST;
* an input packet in progress is completed by the source afterwards and dropped as described in Stream jobs.

Software can make a reset of the block alone safe by clearing CTRL.EN and waiting for STATUS.BUSY to read 0 before reset, because the block then has no transaction or packet in progress.
