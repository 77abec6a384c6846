Herder-DOA interface specification
==================================

Herder-DOA estimates the directions of arrival of radar detections. The host
places one descriptor per detection in one of four descriptor rings in memory.
The engine fetches the descriptor and the detection's snapshot block over AXI4,
checks both end to end, estimates up to K angles by projection and parallel
matching pursuit against a codebook bank, and writes a 64-byte record into the
ring's completion ring. A ring can also ask for the MVDR beam weights that
steer toward each reported angle, which then follow the angles in a longer
record. Every object that the engine reads or writes carries the protected
header of this document.

The method is the one of "A Low Complexity, High Throughput DoA Estimation Chip
Design for Adaptive Beamforming" (section 2.2), with the array size, codebook,
word lengths and cycle counts of this specification.

Builds
------

Both builds come from one configuration struct (``hd_cfg_t`` in ``hd_pkg``).

=====================================  ==============  ==============
Parameter                              Large           Small
=====================================  ==============  ==============
Subarray channels N (max)              16              8
Basis columns Kb (max)                 8               4
Reported angles K (max)                4               3
Codebook banks                         4               2
Codewords per bank                     256             128
Snapshots L (max)                      64              32
Virtual channels V (max)               32              16
Staging slot capacity (samples)        1,024           256
Staging slots                          2               2
AXI data width (bits)                  256             128
Match engine complex MACs              64 (8 x 8)      16 (4 x 4)
MVDR weight complex MACs               4               2
=====================================  ==============  ==============

The small build is ``hd_doa_small``, a wrapper that sets the small constants and
the 128-bit AXI types.

Ports
-----

All ports are synchronous to ``clk_i``.

======================  ===========  ======================  ============================================
Port                    Direction    Type                    Description
======================  ===========  ======================  ============================================
``clk_i``               in           1                       Clock, 450 MHz in the reference flow
``rst_ni``              in           1                       Asynchronous reset, active low
``apb_req_i``           in           ``hd_apb_req_t``        APB4 subordinate request, 12-bit address
``apb_rsp_o``           out          ``hd_apb_rsp_t``        APB4 subordinate response
``axi_req_o``           out          ``axi_req_t``           AXI4 manager request, 40-bit address, 4-bit ID
``axi_rsp_i``           in           ``axi_rsp_t``           AXI4 manager response
``alive_strobe_i``      in           4                       Alive strobe of each monitored source
``alive_count_i``       in           4 x 8                   Alive counter of each monitored source
``own_alive_count_o``   out          8                       The engine's own alive counter
``own_alive_strobe_o``  out          1                       High for one cycle when the own counter steps
``fault_pair_o``        out          2                       Dual-rail fault pair
``irq_done_o``          out          1                       Done interrupt, level
``irq_error_o``         out          1                       Error interrupt, level
======================  ===========  ======================  ============================================

``axi_req_t`` and ``axi_rsp_t`` are ``hd_axi256_req_t`` and ``hd_axi256_rsp_t``
in the large build and the 128-bit variants in the small build. The engine
uses INCR bursts of full-width beats (``size`` equal to the bus width), at
most 16 beats, never crossing a 4 KB boundary, with ``lock``, ``cache``,
``prot`` and ``qos`` zero and every write strobe set. It has at most 16 read
bursts outstanding and holds ``r_ready`` high. It accepts R beats of
different IDs interleaved in any order, and B responses of different IDs in any
order. The fault pair reads 2'b01 when
idle and 2'b10 on a fault. The two other codes never appear, and a safety
manager must treat them as a fault.

Objects
-------

Every object starts on a bus-width boundary with a 16-byte header, followed by
the payload. Fields are little-endian.

=======  ======  ================================================================
Byte     Size    Field
=======  ======  ================================================================
0        4       Data ID
4        2       Sequence counter
6        2       Payload length in bytes, a multiple of 4
8        4       Flags
12       4       CRC-32
16       n       Payload
=======  ======  ================================================================

The CRC is the CRC-32 of IEEE 802.3 (as computed by ``zlib.crc32``) over the
header and the payload in address order, with the CRC field taken as zero.
Bytes after the payload in the last beat are not covered. The flags of inbound
objects are not checked. A record's flags hold the ring number in bits 1:0.

Descriptor
~~~~~~~~~~

A descriptor is a 64-byte object (48-byte payload) read from the ring's
descriptor stream.

=======  ======  ==============  ============================================================
Byte     Size    Field           Meaning
=======  ======  ==============  ============================================================
0        4       snap_addr_lo    Snapshot block address, bits 31:0, bus-aligned
4        4       snap_addr_hi    Bits 39:32 in bits 7:0, other bits ignored
8        4       tag             Copied into the record
12       1       num_ch          N, channels of one subarray
13       1       num_basis       Kb, basis columns
14       1       num_angles      K, angles to report
15       1       num_sub         S, subarrays for spatial smoothing
16       1       num_snap        L, snapshots
17       1       num_virt        V, virtual channels of the block
18       1       bank            Codebook bank
19       1       flags           Bit 0 calibration set, bit 1 forward-backward averaging
20       2       cw_count        Codewords to score, from codeword 0
22       2       thr_frac        Peak threshold as a fraction of the maximum (unsigned 0.16)
24       2       load_frac       Diagonal loading of the MVDR weights as a fraction of the trace (unsigned 0.16), 0 for none. Ignored by a ring without WEIGHTS
26       22      reserved        Ignored
=======  ======  ==============  ============================================================

Snapshot block
~~~~~~~~~~~~~~

The payload holds V x L samples of 4 bytes each in snapshot-major order, so
sample (l, v) is at payload byte ``4 * (l * V + v)``. A sample is the real
part in bits 15:0 and the imaginary part in bits 31:16, both signed. The
expected payload length is ``4 * V * L``.

Codebook load
~~~~~~~~~~~~~

The payload holds a whole bank. Codeword c, element n (n below the build's
maximum N) is at payload byte ``4 * (c * Nmax + n)``, in the sample format. The
expected payload length is 16,384 bytes in the large build and 4,096 in the
small build. A job with N below Nmax uses elements 0 to N - 1 of each
codeword.

Record
~~~~~~

A record is a 64-byte object. Its header takes the data ID from
``REC_DATA_ID`` and the counter from ``REC_COUNTER``, with length 48 and the
ring number in the flags.

=======  ======  ==============  ============================================================
Byte     Size    Field           Meaning
=======  ======  ==============  ============================================================
0        4       tag             The descriptor's tag
4        2       ring_index      The descriptor's index in its ring
6        1       fault           Fault code, 0 when the job ran
7        1       status          Bit 0 low rank, bit 1 fault code not zero, bits 3:2 weight status
8        1       rank            Rank of the basis
9        1       peak_count      Number of valid peaks
10       1       exponent        Block exponent, signed
11       1       edge_mask       Bit p set when peak p lies at the codebook edge
12       4       reserved        Zero
16       32      peaks           Four 8-byte peak entries, peak 0 first
=======  ======  ==============  ============================================================

A peak entry holds the codeword index (2 bytes), the offset (2 bytes, signed,
in units of 2^-15 grid step, so 0.5 is 16384) and the score (4 bytes). Peaks
are ordered by score, highest first, and entries from ``peak_count`` on are
zero. A record with a fault code has the low-rank bit clear, and rank, peak count,
exponent, edge mask and all peaks zero, also when the fault was found after
the QR (an uncorrectable codebook word). Status bits 3:2 are zero in every
record of a ring without WEIGHTS.

Weights record
~~~~~~~~~~~~~~

A ring whose RING_CTRL.WEIGHTS is set writes the weights record in place of
the record above. It holds the 64 bytes of that record, followed by one block
for each angle k from 0 to Kmax - 1, where Kmax and Nmax are the build's
largest K and N. Every block has Nmax weights whatever the job's N, so the
length is fixed per build. The header length is the total length less 16.

==============================  ======  ==============  ============================================================
Byte                            Size    Field           Meaning
==============================  ======  ==============  ============================================================
0                               64      record          The record above, with the weight status in status bits 3:2
64 + 4 (Nmax + 1) k             4       exponent        [7:0] exponent E_k of angle k, signed. Other bits zero
68 + 4 (Nmax + 1) k + 4 n       4       weight          Weight n of angle k: [15:0] I and [31:16] Q, both signed
==============================  ======  ==============  ============================================================

=====  =============  ==============  ===============
Build  Record bytes   Payload length  Completion slot
=====  =============  ==============  ===============
Large  336            320             512
Small  172            156             256
=====  =============  ==============  ===============

Weight n of angle k is ``(I + jQ) * 2^E_k``. Blocks of angles from
``peak_count`` on and weights of channels from N on are zero. When the weight
status is not ok, every byte from byte 64 on is zero.

=====  ========  ========================================================================
Value  Status    Given to
=====  ========  ========================================================================
0      none      Every record of a ring without WEIGHTS, and a job of a weights ring that has a fault code or no peaks
1      ok        A job of a weights ring with peaks and a regular R_l. The record carries its weights
2      singular  A job of a weights ring with peaks and a singular R_l. The record carries its angles and no weights
=====  ========  ========================================================================

Value 3 is never given. A job of a weights ring that has a fault code writes
the full-length record with the fault code, weight status none and zero
weights, so every record of a weights ring has the same length. A singular
R_l is a property of the scene and not a fault. The weights and the singular
rule are defined under MVDR weights below.

Fault codes
-----------

=======  ======================  ===============================================================
Code     Name                    Cause
=======  ======================  ===============================================================
0x00     none
0x11     descriptor CRC          Descriptor failed its CRC
0x12     descriptor counter      Descriptor failed its counter check
0x13     descriptor data ID      Descriptor data ID differs from the stream's
0x14     descriptor length       Descriptor payload length is not 48
0x15     descriptor AXI          A beat of the descriptor read returned SLVERR or DECERR
0x21     snapshot CRC            As above, for the snapshot block
0x22     snapshot counter
0x23     snapshot data ID
0x24     snapshot length         Payload length is not 4 x V x L
0x25     snapshot AXI
0x31     basis                   Kb above N
0x32     slot                    V x L above the staging slot capacity
0x33     smoothing               L x S above 256
0x34     subarray                S above V - N + 1
0x35     range                   A field outside the build (below)
0x36     alignment               Snapshot address not bus-aligned
0x41     bank invalid            The bank was not VALID at admission
0x42     ECC uncorrectable       A codebook word of the job had an uncorrectable error, in its match pass or its weights' codeword reads
0x51     alive                   The ring was poisoned by an alive reaction
=======  ======================  ===============================================================

Every fault code poisons only its own job. The job's record carries the code
and no angles, and other jobs continue. When an object fails several checks,
the code names the first in the order AXI error, CRC, data ID, length, counter.

Registers
---------

Registers are 32 bits wide. An access to an undefined address, a write to a
read-only register and each refused write named below complete with
``pslverr``. A refused write changes nothing. Every access has at least one
wait state. Reset values are given in hexadecimal. RW1C bits are cleared by
writing one, and a new event in the same cycle as the clear leaves the bit set.

Global
~~~~~~

=======  ===============  ======  ============  ==============================================================
Offset   Name             Access  Reset         Fields
=======  ===============  ======  ============  ==============================================================
0x000    ID               RO      48440100      [31:16] block code 4844 ("HD"), [15:8] major version, [7:0] minor version
0x004    BUILD            RO      build         [7:0] Nmax, [15:8] Kb max, [19:16] K max, [23:20] banks, [27:24] staging slots, [28] 256-bit bus
0x008    BUILD2           RO      build         [15:0] codewords per bank, [23:16] L max, [31:24] V max
0x010    CTRL             RW      0             [0] ENABLE admission. [1] ENG_RESET: write 1 to start an engine reset, reads 1 until it ends
0x014    STATUS           RO      9             [0] IN_SERVICE, [1] SAFE, [2] RESET_BUSY, [3] IDLE
0x018    CREDIT           RW      build         [3:0] admission credit (0 refused, reset 4 large, 5 small), [31:16] fetch delay in cycles
0x01C    RANK_FRAC        RW      100           [15:0] rank fraction (unsigned 0.16)
0x020    RANK_FLOOR       RW      40            [26:0] absolute floor on r_kk
0x024    WATCHDOG         RW      10000         [23:0] stage watchdog bound in cycles
0x028    RETRY            RW      3             [3:0] record write retries
0x02C    SKIP_LIMIT       RW      10            [7:0] skip count limit
0x030    PROG_ERROR       RW1C    0             Refused writes, see register writes during operation
0x034    ADMIT_WINDOW     RW      build         [15:0] admission window in cycles (reset 2,100 large, 65,535 small), [31:16] front-end fill in cycles (reset 1,760 large, 944 small)
0x040    BANK_STATUS      RO      0             Bits [2b+1:2b] state of bank b: 0 INVALID, 1 LOADING, 2 VALID
0x044    CB_ADDR_LO       RW      0             Codebook load object address, bits 31:0 (bits below the bus width read 0)
0x048    CB_ADDR_HI       RW      0             [7:0] address bits 39:32
0x04C    CB_CMD           RW      0             Write [1:0] bank with [31] START. Reads [1:0] last bank, [30] BUSY
=======  ===============  ======  ============  ==============================================================

STATUS.IDLE is set when no admitted job is waiting for its record completion
and no codebook load is queued or running. CB_CMD with START is refused while
BUSY or for a bank at or above the build's bank count. A job that names the
bank of a queued or running load is poisoned with the bank-invalid code,
whatever BANK_STATUS shows in that cycle.

PROG_ERROR records writes that were refused because they met running state.
Each bit is set in the cycle after the refused write, and every such write
also raises the programming error source.

=====  ====================================================================
Bit    Refused write
=====  ====================================================================
[3:0]  RING_SIZE, DESC_CONS, REC_COUNTER, DESC_BASE_LO or DESC_BASE_HI of ring r (bit r), RING_CTRL setting ENABLE while ring r is stopped, or RING_CTRL changing WEIGHTS while ring r is enabled or not idle
[4]    CB_CMD with START while a load is queued or running
[5]    A self-test setup register while a self-test is pending or busy
[6]    A calibration coefficient of a set that an admitted job uses
=====  ====================================================================

Self-test
~~~~~~~~~

=======  ===============  ======  ========  ==============================================================
Offset   Name             Access  Reset     Fields
=======  ===============  ======  ========  ==============================================================
0x060    ST_CTRL          RW      0         [0] ENABLE of the timer. [1] TRIGGER and [2] CANCEL: write 1, read 0
0x064    ST_INTERVAL      RW      6DDD0     Timer interval in cycles (0 refused), 450,000 at reset
0x068    ST_ADDR_LO       RW      0         Snapshot object address, bits 31:0
0x06C    ST_ADDR_HI       RW      0         [7:0] address bits 39:32
0x070    ST_SHAPE         RW      0         [7:0] N, [15:8] Kb, [23:16] K, [31:24] S
0x074    ST_SHAPE2        RW      0         [7:0] L, [15:8] V, [23:16] bank, [31:24] flags
0x078    ST_CODEBOOK      RW      0         [15:0] cw_count, [31:16] thr_frac
0x07C    ST_EXP_SIG       RW      0         Expected signature
0x080    ST_LAST_SIG      RO      0         Signature of the last self-test that ran
0x084    ST_STATUS        RO      0         [0] PENDING, [1] BUSY, [3:2] last outcome, [15:8] fault code of the last skip
0x088    ST_PASS          RW      0         Self-tests whose signature matched
0x08C    ST_MISMATCH      RW      0         Self-tests whose signature differed
0x090    ST_SKIP          RW      0         Self-tests that were poisoned
0x094    ST_OVERRUN       RW      0         Expiries and triggers that met a pending or busy self-test
0x098    ST_MVDR          RW      0         [15:0] load_frac, [31] WEIGHTS
=======  ===============  ======  ========  ==============================================================

The setup registers are ST_ADDR_LO to ST_EXP_SIG and ST_MVDR. Their fields
have the meaning and limits of the descriptor fields of the same name. With
ST_MVDR.WEIGHTS set the self-test computes the MVDR weights of its angles as a
job of a weights ring would. The last outcome
in ST_STATUS is 0 (none yet), 1 (pass), 2 (mismatch) or 3 (skipped). The four
counts saturate at FFFFFFFF, and a write of any value clears a count. An event
in the same cycle as that write is counted after the clear, so the count
reads 1. Writes to the self-test block ignore ``pstrb``.

Streams
~~~~~~~

Each inbound stream has three registers at ``0x100 + 0x10 * s``.

=======  ===========  ======  ========  ===================================================================
Offset   Name         Access  Reset     Fields
=======  ===========  ======  ========  ===================================================================
+0x0     DATA_ID      RW      0         Expected data ID of the stream's objects
+0x4     CTRL         RW      101       [7:0] gap window, [8] counter check enable (reset 0 for stream 9), [31] RESYNC: write 1 to forget the reference
+0x8     STATUS       RO      0         [15:0] reference counter, [23:16] skip count, [24] reference valid
=======  ===========  ======  ========  ===================================================================

==========  ===============================  ========
Stream s    Objects                          AXI ID
==========  ===============================  ========
0 to 3      Descriptors of ring s            s
4 to 7      Snapshot blocks of ring s - 4    s
8           Codebook loads                   8
9           Self-test snapshot block         9
==========  ===============================  ========

Rings
~~~~~

Each ring has its registers at ``0x200 + 0x40 * r``.

=======  ===============  ======  ======  =====================================================================
Offset   Name             Access  Reset   Fields
=======  ===============  ======  ======  =====================================================================
+0x00    RING_CTRL        RW      0       [0] ENABLE, [6:4] PRIORITY (7 highest), [8] WEIGHTS. WEIGHTS changes only while disabled and idle
+0x04    DESC_BASE_LO     RW      0       Descriptor ring address, bits 31:6 (bits 5:0 read 0)
+0x08    DESC_BASE_HI     RW      0       [7:0] address bits 39:32
+0x0C    RING_SIZE        RW      4       [3:0] log2 of the entry count, 1 to 15. Written only while disabled, idle and with no descriptor prefetched
+0x10    DESC_PROD        RW      0       [15:0] producer index
+0x14    DESC_CONS        RW      0       [15:0] index of the next descriptor to admit. Written only while disabled and idle
+0x18    CPL_BASE_LO      RW      0       Completion ring address, bits 31:6 (bits 5:0 read 0)
+0x1C    CPL_BASE_HI      RW      0       [7:0] address bits 39:32
+0x20    CPL_HOST_CONS    RW      0       [15:0] the host's consumer index of the completion ring
+0x24    CPL_PROD         RO      0       [15:0] completion index
+0x28    REC_DATA_ID      RW      0       Data ID of the ring's records
+0x2C    REC_COUNTER      RW      0       [15:0] counter of the ring's next record. Written only while disabled and idle
+0x30    RING_STATUS      RO      4       [0] ENABLE, [1] STOPPED, [2] IDLE, [7:4] prefetched descriptors
=======  ===============  ======  ======  =====================================================================

Indices run modulo 2^16. Descriptor i is read from ``DESC_BASE + 64 * (i mod
size)`` and its record is written to ``CPL_BASE + slot * (i mod size)`` with
ring index i, where size is ``2^RING_SIZE`` for both rings. The slot is 64
bytes, and for a ring with WEIGHTS it is the completion slot of the weights
record (512 bytes large, 256 small). For a weights ring the bits of
CPL_BASE below the slot size are taken as zero, so that no record crosses a
4 KB boundary. A write to DESC_CONS also sets CPL_PROD to the same value.
RING_SIZE, DESC_CONS and REC_COUNTER take a write only while RING_CTRL.ENABLE
is clear and RING_STATUS.IDLE is set, and refuse it otherwise (see register writes during
operation). RING_SIZE is also refused while the ring holds a prefetched
descriptor (RING_STATUS[7:4] not zero) or has a descriptor read outstanding,
because those descriptors were read from the slots of the old size. A
DESC_CONS write drops them, and a read that is still outstanding then completes
on the bus and is discarded. It raises no end-to-end fault and leaves the
stream's reference, its reference-valid flag and its skip count as they were.
A beat of it that returns SLVERR or DECERR still raises the AXI read error
source, which reports the bus whatever object the beat belongs to. A
descriptor read, also one dropped this way, is outstanding from its prefetch
until its object has been checked, so a write whose ``pready`` comes 13 or
more cycles after the read's last R beat no longer meets it. DESC_BASE_LO and
DESC_BASE_HI take a write only while RING_CTRL.ENABLE is clear and the ring
has no descriptor read outstanding, and refuse it otherwise (PROG_ERROR[r]).
Descriptors already prefetched stay and are admitted as they were read.
RING_STATUS.IDLE is set when no admitted job of the ring is waiting for its
record completion. RING_STATUS[7:4] counts checked descriptors waiting for
admission. A ring has at most 16 records written and not yet passed by
CPL_PROD, and record assembly for that ring waits beyond that. Forwarded
writes to the safety and calibration blocks ignore ``pstrb``, and writes to
other registers merge it.

RING_CTRL.WEIGHTS selects the weights record for every job of the ring. A
RING_CTRL write that would change WEIGHTS is taken only when, in the cycle of
its ``pready``, ENABLE is clear and RING_STATUS.IDLE is set, so that no job of
the ring is in flight. Otherwise the whole write is refused (PROG_ERROR[r])
and no field of it is taken. A write that clears ENABLE and changes WEIGHTS
is therefore refused, because the ring is still enabled in that cycle, and
the host clears ENABLE first and writes WEIGHTS once the ring is idle. A
write that sets ENABLE and changes WEIGHTS on a disabled, idle ring is taken,
and the ring's first job uses the new value. Each job carries the slot size
of its admission, so its record never moves to another stride.

Safety
~~~~~~

=======  ===============  ======  ==========  =====================================================================
Offset   Name             Access  Reset       Fields
=======  ===============  ======  ==========  =====================================================================
0x400    FAULT_STATUS     RW1C    0           [21:0] sticky status, one bit per fault source
0x404    FAULT_ENABLE     RW      3FFFFF      [21:0] source enable
0x408    FAULT_CLASS0     RW      55455555    Bits [2i+1:2i] reaction class of source i, i = 0 to 15
0x40C    FAULT_CLASS1     RW      555         Bits [2i+1:2i] reaction class of source 16 + i, i = 0 to 5
0x410    FAULT_FIRST      RO      0           [4:0] first source, [11:8] stream of the first E2E fault, [31] valid
0x414    IRQ_STATUS       RW1C    0           [3:0] ring done, [8] error
0x418    IRQ_ENABLE       RW      0           [3:0] done enables, [8] error enable
0x41C    POISON_RINGS     RW      0           Bits [4s+3:4s] rings poisoned while alive source s has a fault
0x420    OWN_ALIVE        RW      3E8         [23:0] period of the own alive counter in cycles (0 refused)
0x424    SAFE_STATUS      RO      0           [0] safe state, [1] own counter held by a watchdog hang
0x428    ECC_CORR         RW      0           Codebook words corrected, saturating. A write clears it
0x42C    ECC_UNCORR       RW      0           Uncorrectable codebook words, saturating. A write clears it
0x430    ECC_LAST         RO      0           [8:0] word address, [17:16] bank, [30] uncorrectable, [31] valid
0x434    BUS_TIMEOUT      RW      10000       [23:0] age bound of the oldest read and the oldest write in cycles (0 refused)
=======  ===============  ======  ==========  =====================================================================

Each alive source s has four registers at ``0x440 + 0x10 * s``.

=======  ===============  ======  ========  =====================================================================
Offset   Name             Access  Reset     Fields
=======  ===============  ======  ========  =====================================================================
+0x0     ALIVE_CTRL       RW      100       [0] enable, [15:8] expected increment
+0x4     WIN_MIN          RW      0         [23:0] minimum strobe interval in cycles
+0x8     WIN_MAX          RW      FFFFFF    [23:0] maximum strobe interval in cycles
+0xC     ALIVE_STATUS     RW1C    0         [0] stall, [1] jump, [2] early, [3] expiry
=======  ===============  ======  ========  =====================================================================

Fault sources:

======  =======================  ======  =======================  ======  ========================
Bit     Source                   Bit     Source                   Bit     Source
======  =======================  ======  =======================  ======  ========================
0       E2E CRC                  7       record retries out       14      alive early
1       E2E counter              8       stray AXI beat           15      alive expiry
2       E2E data ID              9       codebook load failed     16      stage watchdog
3       E2E length               10      ECC corrected            17      configuration reject
4       E2E resync               11      ECC uncorrectable        18      self-test mismatch
5       AXI read error           12      alive stall              19      self-test skipped
6       AXI write error          13      alive jump               20      programming error
                                                                  21      bus timeout
======  =======================  ======  =======================  ======  ========================

Reaction classes are 0 (status and interrupt), 1 (fault pair) and 2
(fault pair and safe state). Class 3 acts as class 2. FAULT_FIRST is cleared
when FAULT_STATUS becomes all zero.

ECC_CORR and ECC_UNCORR count every codebook word read that the SECDED code
corrected or found uncorrectable, whatever FAULT_ENABLE holds. A count
saturates at FFFFFFFF, a write of any value clears it, and a word reported in
the same cycle as that write is counted after the clear. ECC_LAST holds the
bank and word address of the last such word, with bit 30 set when it was
uncorrectable. Bit 31 is set by the first report after reset. The engine reset
keeps all three registers. A job whose fault code is set when it reaches the
match engine reads no codeword and so is never counted. A job that meets an
uncorrectable word still reads every codeword it names, and each is counted.

Calibration
~~~~~~~~~~~

Coefficient v of set c is at ``0x800 + 0x100 * c + 4 * v`` for v below Vmax,
reset 0x00004000: the real part in bits 15:0 and the imaginary part in bits
31:16, both signed with 14 fraction bits. Other addresses from 0x800 to 0x9FF
are undefined. A write to a set that an admitted job uses is refused. A write
to an undefined address completes with ``pslverr`` as at any other undefined
address, whatever set is in use, and never sets PROG_ERROR[6].

Operation
---------

Rings and admission
~~~~~~~~~~~~~~~~~~~

The host writes descriptors, then DESC_PROD. While a ring is enabled, the
engine prefetches up to two descriptors in index order, and only those before
DESC_PROD. A descriptor that fails its end-to-end check, or whose read fails,
still becomes a job with its ring index and a fault code, so the ring advances
and no descriptor is lost.

A ring is a candidate for admission when its next descriptor has been checked,
the ring is enabled and not stopped, and its completion ring has room:
``(index - CPL_HOST_CONS) mod 2^16 < size``. Admission also needs
CTRL.ENABLE, no safe state, no engine reset, a free admission credit, the
fetch delay elapsed and, for a job that will run, a free staging slot and a predicted match start within the admission window. At
most one job is admitted every two cycles. No record is started while an
engine reset drains or in the safe state. The
engine arbitrates only among candidates that meet all their conditions, so a
ring that is full or waiting never blocks another. A pending self-test that is
a candidate (see self-test below) wins over every ring. Otherwise the highest
PRIORITY wins, and rings of equal priority take turns in round-robin order.

A descriptor that passed its checks is then validated. The rules are applied
in the order of the table, and the first that fails gives the fault code.

=====  ==========================================================================
Code   Rule that fails
=====  ==========================================================================
0x51   The ring is poisoned by an alive reaction
0x35   A field lies outside the build. N must be 1 to Nmax, Kb 1 to Kb max, K 1 to
       K max, L 1 to L max, V 1 to V max, S at least 1, cw_count 1 to the
       codewords per bank, and the bank below the bank count
0x31   Kb is above N
0x32   V x L is above the staging slot capacity
0x33   L x S is above 256
0x34   S is above V - N + 1
0x36   The snapshot address is not bus-aligned
0x41   The bank is not VALID
=====  ==========================================================================

A job rejected for its configuration (0x3x) also raises the configuration
reject source.

Admission credit
~~~~~~~~~~~~~~~~

Every admitted job takes one credit, which it returns when it enters the match
engine. The credit therefore limits the jobs between the start of their
snapshot fetch and the start of their match pass. With the match engine
saturated, a job starts its fetch C match passes before its own, which is
512 x C cycles in the large build and 256 x C in the small build. The front
end of the job must fit in that window, or the match engine waits for it. The
table gives the front end at the target job of each build with 400-cycle
reads. The verdict, hd_cond and hd_cov figures are the cycle budgets of those
units, and the QR array latency, from its first basis row to its last Q^H
row, is measured by the QR unit test of ``make test``.

======================================  =====  =====
Cycles                                  Large  Small
======================================  =====  =====
Fetch to the last snapshot beat         464    432
Verdict, hd_cond and hd_cov             415    85
QR array                                874    426
Front end                               1,753  943
Window at C = 4                         2,048  1,024
Window at C = 5                         2,560  1,280
======================================  =====  =====

At C = 4 the large build has about 295 cycles of the window to spare. The
small build has about 80, which the hand-off cycles between the units and the
spread of the budget figures can use up, so it takes C = 5 and has about 340
to spare. The large build cannot take C = 5, because the latency from the
last snapshot beat is about 512 x C - 164 at 100-cycle reads plus 910 cycles
of match, peak search and record, which is about 2,790 at C = 4 and 3,300 at
C = 5. While the window holds the front end, this latency does not depend on
the QR latency, since a longer front end only shortens the wait for the match
engine. The small build has no latency target, and C = 5 adds 256 cycles to
its latency. The reset value of CREDIT is therefore 4 in the large build and
5 in the small build. The fetch delay makes admission wait the given number of
cycles after each credit returns.

Admission window
~~~~~~~~~~~~~~~~

The credit bounds the latency only while fetches are spaced by the match
engine. Two jobs admitted back to back from idle, the first with 400-cycle
reads and the second with 100-cycle reads, put the second job behind two match
passes after a short front end, which gave up to 3,023 cycles of latency in
the large build without the window (``make random-start/latency_pair-large``).
The engine therefore keeps a predicted match backlog, which is the number of
cycles until the match engine will have finished every admitted job, where
each job that will run is taken to start its pass no earlier than the front-end
fill after its admission. When such a job is admitted, the backlog becomes
the larger of the backlog and the fill, plus the job's match pass (cw_count,
doubled when N is above the match engine's elements per word), and it falls by
one every cycle. A job that will run, or a self-test, is admitted only while
the backlog is at most the window, that is, while its own match start is
predicted within the window. Poisoned jobs are not held by it.

The fill is the front end of the table above, 1,760 cycles in the large
build. The latency of a job is at most its predicted match start, less its
own shortest fetch (about 165 cycles at 100-cycle reads), plus 910 cycles of
match, peak search and record. A window of 2,100 cycles therefore bounds it
near 2,860 cycles and leaves about 140 for write back-pressure. The latency
target is specified for up to 50 cycles of write back-pressure per record,
counted as the cycles in which its ``aw_valid`` or one of its ``w_valid``
beats is high and the matching ready is low, and for B responses within 400
cycles of the record's last W beat. The engine keeps at most four record
writes waiting for their B responses, over all rings, so a B response later
than about four match passes (2,048 cycles) holds back the records behind it.
With the match engine saturated at C = 4, the backlog when a credit returns is
four passes (2,048 cycles), so the window does not hold back the target rate. The small
build has no latency target and takes a window of 65,535 cycles, which never
holds a job. The window and the fill are set in ADMIT_WINDOW.

A weights job holds the QR array for a basis pass and its MVDR pass, Q cycles
in all, during which the match engine would idle. Its span in the backlog is
therefore Q instead of its match pass, with ``Q = B + (N + R) x max(2N, 27) +
35P`` for N the build's largest N on its P QR processors, where ``B = 27N`` is
the basis pass and ``R = N - P`` the recirculated rows (the last term is zero
when R is zero). That gives 1,480 cycles in the large build and
680 in the small build at the target sizes, against 1,424 and 674 measured in
the QR unit test, so that the prediction never runs short of the array. A
second count predicts the end of the QR work. A weights job sets it to its
match start plus Q, and a job without weights that is admitted while it runs
sets it to its match start plus B and takes a span of at least B. With no
weights job in flight the count stays zero, and admission is exactly as
described above. A stream of weights jobs is then spaced by Q (1,480 and 680
cycles, against the targets of 1,536 and 768), and a weights job's predicted
match start is still within the window, so its latency is at most the window
plus the MVDR pass, the weights and the record (about 1,000, 520 and 150
cycles), about 3,800 cycles against its target of 5,000.

Records and completion
~~~~~~~~~~~~~~~~~~~~~~

Records leave in admission order, which is ring order within every ring.
Every record, a weights record too, is written as one burst (11 beats for a
weights record in either build). A record write whose response is SLVERR or
DECERR is written again whole, up to RETRY times. Later records of the same
ring may be written before the retry.
CPL_PROD advances in index order over records whose write completed OKAY, and
a done interrupt status bit of the ring is set whenever it advances. When the
retries of a record run out, the ring stops. RING_STATUS.STOPPED is set,
ENABLE is cleared, the record retries source fires, and no later record of that
ring is written until the host recovers the ring.

A stopped ring keeps its completion index at the failed record, so it cannot
run again from where it stopped. While STOPPED is set, a RING_CTRL write that
sets ENABLE is refused (PROG_ERROR[r]) and changes neither ENABLE nor PRIORITY.
A DESC_CONS write, which the recovery makes once the ring is idle, clears
STOPPED, and the ring can then be enabled. A RING_CTRL write that clears
ENABLE is taken as usual. The engine reset also clears STOPPED.

Stream checks
~~~~~~~~~~~~~

The engine keeps, for every stream, a reference counter, a reference-valid
flag and a skip count. For an object with counter c, let d = (c - reference)
mod 2^16 and lim = window + skip. The counter check passes when d is between 1
and lim. An object commits only when every check passes. A commit sets the
reference to c and clears the skip count. A failed object adds one to the skip
count. An object that fails only its counter check with d between lim + 1 and
2^15 - 1 still moves the reference to c and clears the skip count, so a
forward jump costs one job and never locks the stream. A repeat (d = 0) and an
older counter (d of 2^15 or more) never move the reference.

Every job that is poisoned at admission never reads its snapshot block. Its
ring's snapshot stream counts it, and the next snapshot read of that ring adds
the count to the skip count just before its own counter check. A commit of an
earlier object in flight therefore cannot erase it.

The first object after reset, an engine reset or a RESYNC passes the counter
check with any counter. A skip count that reaches SKIP_LIMIT raises the resync
fault source once, in the cycle of the object or skipped job that brings it to
the limit, and stays at the limit until a commit or a RESYNC. Objects that
fail while the count is already at the limit do not raise the resync source
again. The counter
check of a stream can be disabled, and is disabled at reset for the self-test
stream, whose object is read again at every interval.

The ID, length and counter checks of a header and the verdict of the previous
object of the same stream are made in one pipeline stage, which also writes the
stream table. A header that arrives in the cycle after the last beat of its
stream's previous object is therefore checked against that object's verdict,
with no stall and no bypass. An ID, length or counter fault is signalled 6
cycles after the object's header beat, a CRC fault 6 cycles after its last
beat, and the verdict follows 7 cycles after the last beat. In every case the
fault pair leaves idle within 32 cycles of the offending beat when the source's
class is 1 or 2. An object with an AXI error on any beat fails with the AXI
fault and signals no CRC fault. An AXI error on the header beat also
suppresses the ID, length and counter faults, but those of a header that
arrived without error are signalled 6 cycles after it, before a later beat
can show an error, so such an object can raise both.

The skip count that travels with a snapshot read is added on that object's
header beat, before its window check, and the sum is capped at SKIP_LIMIT.
With the counter check disabled, a commit still writes the reference.

Two cases cost one extra job but never lock a stream. When the next read of
a stream after a poisoned job returns the object that the poisoned job would
have read, that object commits, because end-to-end protection cannot tell it
from a fresh one, and the following object fails its counter once before the
forward-jump rule realigns the stream. A gap window of 2 or more avoids that
loss. Likewise a jumped object that failed on an AXI error and is read again
moves the reference by the jump rule, so one more object is lost before the
stream realigns.

Codebook banks
~~~~~~~~~~~~~~

A bank is INVALID, LOADING or VALID, and INVALID after reset. CB_CMD with
START makes the bank INVALID at once, so no new job can select it, and queues
the load. The load waits until no admitted job still uses the bank, then the
bank is LOADING while its object is read. It ends VALID when the object passes
every check, and INVALID otherwise, with the codebook load source raised. A
job never mixes banks, because its bank is fixed at admission and cannot be
reloaded while the job holds it. A job of a weights ring reads the codewords
of its peaks again for its weights, after its match pass, and holds its bank
until those reads are done, or until it is found to need none (a fault code,
no peaks or a singular R_l).

Every codeword sample (32 bits) is stored with 7 check bits of a (39,32)
Hsiao SECDED code, written by the load and checked on every read of a job.
A single-bit error is corrected in the read path, so scores and records are
unchanged, and is counted with the ECC corrected source. Corrected words are
not written back, so the same error is corrected and counted on every read of
that word. A read with a double-bit error in any sample poisons the job that
made it (code 0x42, no angles) and raises the ECC uncorrectable source. A
VALID bank becomes INVALID in the same event, so no new job can select it
until it is reloaded. Jobs already admitted on that bank finish as usual and
are judged on their own reads only. A LOADING or INVALID bank keeps its
state, and a load that is already queued stays queued. The codeword reads of
a weights job are checked, corrected and counted in the same way, and a
double-bit error in one of them poisons the job with code 0x42, so its record
carries no angles and no weights. One read reports at
most one event, uncorrectable before corrected. Three or more flipped bits in
one sample can be miscorrected.

Self-test
~~~~~~~~~

The self-test is a known-answer job that the engine runs on its own. Its
fields come from the setup registers, so the host sets it up once. It is
admitted as an ordinary job, its snapshot object is read on stream 9, and it
runs through the whole datapath, but it has no ring and writes no record. Its
signature is compared with ST_EXP_SIG when it finishes.

While ST_CTRL.ENABLE is set the timer counts clock cycles and expires every
ST_INTERVAL cycles. Setting ENABLE and writing ST_INTERVAL restart the count,
so the first expiry comes ST_INTERVAL cycles after the write. A write of
TRIGGER has the effect of one expiry, whatever ENABLE holds. An expiry makes a
self-test PENDING. An expiry or trigger in a cycle in which a self-test is
already PENDING or BUSY is not queued but adds one to ST_OVERRUN. When an
expiry and a trigger meet in a cycle with none pending or busy, one self-test
becomes pending and the other adds one to ST_OVERRUN. CANCEL withdraws a
PENDING self-test that has not been admitted, with no outcome counted, and a
TRIGGER in the same write is ignored.

A PENDING self-test is a candidate for admission when its bank is VALID and no
load of that bank is queued or running, or when its setup breaks a
configuration rule, and when the conditions that every job needs are met
(CTRL.ENABLE, no safe state, no engine reset, a free credit, the fetch delay
and, for a self-test that will run, a free staging slot and the admission
window). It does not need a
completion slot. A self-test that is not a candidate stays PENDING and never
stops the rings. Admission moves it from PENDING to BUSY, takes one credit,
which returns when the job enters the match engine, and holds its bank, so
that a load of that bank waits until the self-test has left the match engine
(with WEIGHTS, until it has read the codewords of its weights or found that it
needs none).
POISON_RINGS does not apply to it. Records of every ring keep their order
around a self-test.

Validation applies the descriptor rules in the same order, so a setup that
breaks one is admitted at once with its configuration fault code and raises the
configuration reject source. The snapshot object must carry the DATA_ID of
stream 9, and its payload length is ``4 * V * L`` as for every snapshot block.
It passes every check of the object format, except that the counter check of
stream 9 is disabled at reset, because the same object is read at every
interval.

The signature is the CRC-32 of the object format (``zlib.crc32``, initial value
FFFFFFFF and final XOR FFFFFFFF) over this byte sequence:

#. the job's cw_count scores in codeword order, each as 4 bytes, least
   significant byte first;
#. the 40 bytes that a record of the job would carry at payload bytes 8 to 47
   (rank, peak count, exponent, edge mask, four zero bytes and the four peak
   entries, with entries from the peak count on all zero);
#. only when ST_MVDR.WEIGHTS is set and the weight status is ok, the weights
   as a weights record would carry them, in record order: for each angle k
   below the peak count, the exponent word of angle k and then its Nmax
   weight words (zero from N on), each as 4 bytes, least significant byte
   first. These are the record's bytes 64 to ``64 + 4 (Nmax + 1) p - 1``
   for a peak count p.

Nothing follows the peaks when WEIGHTS is clear or the weight status is none
or singular. The signature depends only on the object, the codebook bank, the
calibration set, RANK_FRAC, RANK_FLOOR and ST_MVDR, so the host can run the
self-test once, read ST_LAST_SIG and program it into ST_EXP_SIG.

==========================================  ==================================================================
Self-test ends                              Outcome
==========================================  ==================================================================
Signature equals ST_EXP_SIG                 ST_PASS + 1, last outcome 1
Signature differs from ST_EXP_SIG           ST_MISMATCH + 1, last outcome 2, self-test mismatch source
Job poisoned for any reason                 ST_SKIP + 1, last outcome 3, its fault code in ST_STATUS[15:8], self-test skipped source
==========================================  ==================================================================

A self-test that ran writes its signature into ST_LAST_SIG, and a skipped one
leaves ST_LAST_SIG unchanged. A skipped self-test is never counted as a
mismatch. It can be poisoned by a snapshot E2E or AXI fault, a configuration
fault, an invalid bank or an uncorrectable codebook word, also one of the
codeword reads for its weights. BUSY clears and the outcome is counted at most
16 cycles after the job leaves the peak search, or with WEIGHTS after its
weights are computed.

The timer runs in every state except ``rst_ni``, and these cases follow from
the rules above:

- An expiry during an engine reset is handled as at any other time. The clear
  at the end of the engine reset drops a BUSY self-test with no outcome
  counted, keeps a PENDING one, and keeps the timer count and every self-test
  register.
- In the safe state no self-test is admitted, so a PENDING one stays pending
  and every later expiry adds to ST_OVERRUN. A BUSY one either finishes with
  its outcome or is dropped by the engine reset that leaves the safe state.
- During a reload of the self-test's bank the self-test stays PENDING, every
  further expiry adds to ST_OVERRUN and the rings run on. It is admitted when
  the bank is VALID again. A failed reload leaves it PENDING until the bank is
  loaded or CANCEL is written.

Register writes during operation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A register write never corrupts the block. A write that would change state
that a running job or transfer depends on is refused. It changes nothing,
completes with ``pslverr``, sets its PROG_ERROR bit and raises the programming
error source. Every other write takes effect as listed.

==============================================  ========================================================================
Write                                           Outcome
==============================================  ========================================================================
RING_SIZE, DESC_CONS, REC_COUNTER               Taken while the ring is disabled and idle (RING_SIZE also with no descriptor prefetched), refused otherwise (PROG_ERROR[r])
DESC_BASE_LO, DESC_BASE_HI                      Taken while the ring is disabled and has no descriptor read outstanding, refused otherwise (PROG_ERROR[r])
RING_CTRL setting ENABLE                        Refused while the ring is stopped (PROG_ERROR[r])
RING_CTRL changing WEIGHTS                      Taken while the ring is disabled and idle in the cycle of the write's ``pready``, refused whole otherwise (PROG_ERROR[r]), also when the same write clears ENABLE
CB_CMD with START                               Refused while a load is queued or running (PROG_ERROR[4])
Self-test setup registers                       Refused while a self-test is PENDING or BUSY (PROG_ERROR[5])
Calibration coefficient                         Refused while an admitted job uses the set (PROG_ERROR[6])
RING_CTRL clearing ENABLE                       Prefetch and admission of the ring stop. Admitted jobs finish and write their records, and RING_STATUS.IDLE then sets
DESC_BASE, CPL_BASE                             Used by the next descriptor read or record address. Prefetched descriptors are kept
REC_DATA_ID                                     Used by records assembled after the write
CB_ADDR_LO, CB_ADDR_HI                          Used by the next load. A queued or running load keeps its address
CREDIT                                          At once. Admission waits until the credits in use fall below a lower limit. A new delay applies from the next credit return
ADMIT_WINDOW                                    At once. The backlog already predicted is kept, and a new fill applies from the next admission
RANK_FRAC, RANK_FLOOR                           Copied whole into each job at its admission
CPL_HOST_CONS, POISON_RINGS                     Used by admissions as given under contention
WATCHDOG, RETRY, SKIP_LIMIT                     At once. A value lowered below a running count acts as given under contention
Stream DATA_ID and CTRL                         Used by headers checked after the write. A header checked in the cycle of the write may see either value
CTRL.ENG_RESET during an engine reset           No further effect. The running engine reset completes once, and ENABLE takes the written value
ST_CTRL, ST_INTERVAL                            At once, as described under self-test
ST_PASS to ST_OVERRUN, ECC_CORR, ECC_UNCORR     Clear the count
OWN_ALIVE                                       The new period applies at once
BUS_TIMEOUT                                     At once, also for the transaction being aged
ALIVE_CTRL, WIN_MIN, WIN_MAX                    Used from the next cycle, also for the interval already running. Clearing the enable disarms the source
==============================================  ========================================================================

Value checks are separate. A write of 0 to CREDIT, OWN_ALIVE, BUS_TIMEOUT or
ST_INTERVAL, a RING_SIZE outside 1 to 15 and a CB_CMD START for a bank at or
above the bank count complete with ``pslverr`` and change nothing, but do not
touch PROG_ERROR.

Datapath
~~~~~~~~

These rules define the arithmetic that the reference model follows.

Calibration. Each sample x of virtual channel v is multiplied by coefficient v
of the job's set: ``y_re = (x_re c_re - x_im c_im + 2^13) >> 14`` and likewise
for the imaginary part, with an arithmetic shift.

Block exponent. With m the largest ``|y_re|`` or ``|y_im|`` of the block, the
exponent e is the smallest integer from -8 to 3 with ``m * 2^-e <= 32767``.
Each sample is scaled by ``2^-e`` (a right shift rounds to nearest) and
saturated to plus or minus 32767. The record reports e.

Smoothing. For every snapshot l and every subarray s from 0 to S - 1, the
vector of channels s to s + N - 1 enters the covariance.

Basis. The covariance R is accumulated over all L x S vectors. With
forward-backward averaging enabled the basis is ``B[i][k] = (R[i][k] +
conj(R[N-1-i][N-1-k])) / 2`` for k below Kb, otherwise ``B[i][k] = R[i][k]``.
B is multiplied by the power of two that brings its largest real or imaginary
part into [2^22, 2^23), which does not change Q, and every part is then
rounded to an integer, a half rounding up. The QR takes B in 27-bit words.

Orthonormalization. Q and R come from the complex Givens QR of B, with every
r_kk real and non-negative. A rotation whose input is exactly zero is the
identity. Column k is kept when r_kk is at least RANK_FLOOR
(in units of the scaled B), and its row of Q^H is zero otherwise. The rank is
the number of columns with r_kk at least RANK_FLOOR and at least
``(max_r * RANK_FRAC) >> 16``, where max_r is the largest r_jj and the product
is truncated. The record's low-rank flag is set when the rank is below Kb, and
a job of rank zero reports no peaks.

Rank floor. The floor exists for an exactly rank-deficient B (a zero channel,
identical channels, an all-zero block), where the array leaves only rounding
residue in the r_kk of a column that lies in the span of the columns before
it. The reset value is derived from the largest residue that an adversarial
search finds in the bit-exact model of the array that the QR unit test checks
the RTL against (``python3 dv/scripts/hd_floor_search.py``, seed 1). The
search covers every N from 2 to 16 and every Kb from 2 to min(N, 8). Each
basis is the product of two matrices, one of which holds small Gaussian
integers. That factor either repeats or sums earlier columns (coefficients 1,
-1, j, -j, 1 + j and its signs and quarter turns, 2 and its quarter turns) at
any column position, or copies channels (times 1, -1, j or -j) and zeroes
others so that fewer than Kb of them are independent. The other factor has
Gaussian, unit-modulus, equal-phase, steering-vector or corner entries under a
common phase (45 degrees or random), and B is scaled so that its largest part
lies between 2^-12 of full scale and full scale (2^23 - 1). For each size the
search draws 512 bases and then 20 generations of 256 mutants of the eight
worst so far, each mutant with perturbed entries, phase or magnitude, or one
coefficient changed. That is 5,696 bases a size with the 64 that are also run
through the model itself to check the search's batch emulation, and 478,464
bases in all. The worst basis of every size is confirmed by the model. A
column counts when it lies in the span of the independent columns before it
with coefficients whose moduli sum to at most 2, which covers a repeated
column of either sign or turned by a quarter, and the sum of two columns.

.. list-table::
   :header-rows: 1
   :widths: 40 45 15

   * - Case
     - Basis
     - r_kk
   * - Largest residue found
     - N = 13, Kb = 5, column 3 equal to -2 times column 2, largest part 0.95
       of full scale
     - 22
   * - Largest residue of a search of the small build's sizes (``--max-ch 8
       --max-basis 4``, 102,528 bases)
     - N = 7, Kb = 3, column 1 equal to 1 - j times column 0
     - 10
   * - Column 1 the negative of column 0
     - N = 16, Kb = 2, entries near full scale at 45 degrees
     - 19
   * - Smallest r_kk of a genuine column in the accuracy scenes
     - 2,000 scenes of seed 1, large and small build
     - 1,998 and 2,608

The reset value 0x40 is twice the largest residue found (44), rounded up to a
power of two. The full search found at most 12 at the small build's sizes. The
last row comes from the emulation of the datapath (``dv/scripts/hd_fixed.py``)
over the scenes that ``dv/scripts/hd_scene.py`` writes for the accuracy runs,
so the floor lies 31 times below the weakest genuine column of the large build
and 40 times below that of the small build. The QR unit test runs the basis of
the first row (``floor_searched``, from ``dv/unit/qr/floor_worst_large.txt``),
that of the second row in the small build (``floor_worst_small.txt``) and the
basis of the third row (``floor_issue``, its first eight channels in the small
build), and its model refuses to run when a dependent column of its rank cases
leaves more than half of RANK_FLOOR. A column that depends on earlier ones
through larger coefficients leaves more residue, so the floor does not cover
it. A shorter search at N = 16 found 28, 44 and 82 for coefficient sums up to
4, 8 and 16.

Singular covariance. RANK_FLOOR also decides whether the loaded covariance
R_l of a weights job (see MVDR weights below) is singular. R_l is singular when
any diagonal entry u_kk (k below N) of its factor U is below RANK_FLOOR, in
units of the scaled R_l. The record then carries the singular weight status
and no weights, and the job has no fault. Neither the rank fraction nor the
zeroing of rows applies to R_l.

Scores. Codeword c is scored by the squared norm of Q^H a over the kept rows.
The score is a 32-bit unsigned integer that saturates, close to
``|Q^H a|^2 / 4`` when Q^H has orthonormal rows and the codeword elements are taken
as 16-bit integers. Only the order of scores matters to the peak rules, so the
reference model compares peak indices and offsets, not score values.

Peaks. The threshold is ``(max * thr_frac) >> 16``. A peak is a local maximum
whose score is at or above the threshold. A run of equal scores (a plateau)
counts as one peak only when both its outer neighbours are lower, and a
neighbour outside the scored range counts as lower. A plateau is reported at
its centre, the lower middle for an even width. The K largest peaks are kept,
the lower index winning a tie. A single-point peak gets the offset
``d = (s[i-1] - s[i+1]) / (2 (s[i-1] - 2 s[i] + s[i+1]))`` clamped to plus or
minus 0.5. Its magnitude is truncated to the 2^-16 step and then rounded to
the 2^-15 step, a half rounding up. A plateau gets offset 0 for an odd width
and +0.5 for an even width. A peak reported at codeword 0 or ``cw_count - 1`` gets offset 0 and its
edge flag.

MVDR weights
~~~~~~~~~~~~

A job of a ring with WEIGHTS set, and a self-test with ST_MVDR.WEIGHTS set,
computes for every reported angle k the MVDR weight vector
``w_k = R_l^-1 a_k / (a_k^H R_l^-1 a_k)``. Its angles, rank and exponent are
those it would report without WEIGHTS, and jobs of other rings are not
affected.

Covariance. R_fb is the N x N covariance R of the basis rule, taken over
every column. With forward-backward averaging enabled ``R_fb[i][k] = (R[i][k]
+ conj(R[N-1-i][N-1-k])) / 2`` for every i and k, otherwise R_fb = R. The
loading is ``d = (trace(R_fb) * load_frac) >> 16``, truncated and in the units
of the covariance accumulator, and ``R_l = R_fb + d I``. R_l is multiplied by
the power of two that brings its largest diagonal entry into [2^22, 2^23),
the range of the scaled basis, and every part is rounded to the nearest
integer. An all-zero R_l stays zero and is singular.

Factor. The complex Givens QR of ``[R_l | I]`` gives ``R_l = Q U`` with U
upper triangular, every u_kk real and non-negative, and Q^H. A rotation whose
input is exactly zero is the identity, and every row of U and Q^H is kept.
When R_l is singular by the rule for a singular covariance above, the job
computes no weights.

Steering vector. a_k holds elements 0 to N - 1 of codeword ``peak_index(k)``
of the job's bank as stored, taken as 16-bit integers. The peak's offset is
not used.

Weights. For every angle k below the peak count:

#. ``y_k = Q^H a_k``;
#. z_k solves ``U z_k = y_k`` by back substitution;
#. ``d_k = a_k^H z_k``, a complex number;
#. ``w_k = z_k / d_k``.

Division by the complex d_k, and not by its real part, keeps ``w_k^H a_k = 1``
up to the quantization of w_k even where rounding leaves d_k an imaginary
part. The scale of R_l cancels in w_k, so w_k is in the units in which the
elements of a_k are integers.

Format. w_k is given as 16-bit I and Q parts with one signed exponent E_k per
angle, and weight n is ``(I_n + jQ_n) * 2^E_k``. E_k is the smallest integer
for which every real and imaginary part of ``w_k * 2^-E_k``, rounded to
nearest, lies within plus or minus 32767, and I_n and Q_n are those rounded
parts. The numeric precision section of the microarchitecture gives the
fixed-point steps of the weights bit for bit, the rounding of ties included,
and its emulation gives the expected weights of a scene and the self-test
signature.

Accuracy. The weights are compared with a floating-point model of the rules
above over 2,000 random scenes of each build at the target sizes (N = 16 and
K = 4 large, N = 8 and K = 3 small), with load_frac drawn per scene from 1
up. At least 99% of the weight vectors lie within 1% relative error (the norm
of the difference over the norm of the model's vector), and every vector has
``abs(w_k^H a_k - 1)`` of at most 1%. With load_frac = 0 the smallest
eigenvalue of R_l can be as small as the rounding of its parts, which alone
moves w_k by several percent, so that error is measured and stated with no
bound.

Safety
~~~~~~

Every fault source has an enable, a sticky status and a reaction class. The
fault pair shows the fault code while any enabled status bit of class 1 or 2 is
set, and returns to idle when those bits are cleared. A status bit of class 2
puts the engine into the safe state. In the safe state the engine admits no
job, lets outstanding transactions finish and writes no more records. From
the first cycle of the safe state no ``ar_valid`` or ``aw_valid`` rises. An
address whose valid was already high stays valid until it is accepted, every
accepted write sends all its W beats, and ``r_ready`` and ``b_ready`` stay
high, so the safe state never leaves a burst open on the interconnect. Only
``rst_ni`` and the engine reset leave it. The stage watchdogs are held cleared
in the safe state.

A stage watchdog fires when a stage holds a job for WATCHDOG cycles without
progress. It raises the stage watchdog source and holds the own alive
counter while the hang lasts. The own alive counter otherwise counts in every
state, the safe state included, stepping by one every OWN_ALIVE cycles.

Status bits are set in the cycle after their event. The fault pair leaves idle
two cycles after the event reaches the safety unit, and the interrupts and the
ring poisoning follow their status bits by one cycle. The safe state is entered
in the cycle after an event of an enabled source of class 2, or after the
class of a bit that is already set is raised to 2. An event in the same cycle
as the end of an engine reset wins, but a bit that stays set through an engine
reset does not enter the safe state again. FAULT_FIRST takes the lowest source
number when several sources fire in one cycle, and its stream field reads 0
until an E2E fault arrives. A write of zero to OWN_ALIVE is refused, the first
own strobe comes OWN_ALIVE cycles after reset, and a new period takes effect
at once.

A stage watchdog trips after WATCHDOG + 1 busy cycles without progress. It
raises source 16 once per hang, and the stage re-arms when it moves or goes
idle. The trip is registered once more than other events on its way to the
safety unit, so source 16 is raised in the cycle after the trip and its status
bit is set two cycles after it. The own counter stops whatever FAULT_ENABLE holds, and SAFE_STATUS[1]
is set, until every tripped stage has moved or gone idle. The counter then
resumes from the value it held, with its next step exactly OWN_ALIVE cycles
after the first cycle in which SAFE_STATUS[1] reads 0. An engine reset and
``rst_ni`` also end the hold. A hold that began before the safe state lasts
into it until the tripped stages have moved or gone idle.

Eight stages are watched: hd_cond, hd_cov, hd_qr, hd_match, hd_peak, the
weight computation of hd_mvdr, the record assembly of hd_jobs, and the AXI
manager. The AXI manager is busy while
a burst is outstanding, a request waits for its address handshake or a write
burst is open, and it moves on every AR, R, AW, W or B handshake. A read or
write that the interconnect never answers therefore trips the watchdog once
the rest of the engine has come to a stop behind it.

The bus timeout watches single transactions. The oldest read is aged from the
first cycle of its ``ar_valid`` to its last R beat, and the oldest write from
the first cycle of its ``aw_valid`` or of its first ``w_valid``, whichever
comes first, to its B response. A read or write becomes the oldest when the
one before it ends, and its age then counts from its own start. When either
age passes BUS_TIMEOUT cycles, the bus timeout source (21) fires, also while
other transactions move, and fires once for that transaction. Counting the
first cycle of the valid as cycle 1, a read whose last R beat (or a write
whose B response) is on the port in cycle BUS_TIMEOUT or earlier does not
fire, and the oldest one still open in cycle BUS_TIMEOUT + 1 does. A
transaction already past the bound when it becomes the oldest sets its status
bit at most 8 cycles after the last R beat or B response of the one before it.
The own alive counter keeps counting. A transaction that the interconnect
never completes can only be recovered by ``rst_ni``, because the engine reset
waits for every outstanding transaction. The fault pair leaves idle within
BUS_TIMEOUT + 32 cycles of the start of the transaction when the source's
class is 1 or 2.

Alive monitoring
~~~~~~~~~~~~~~~~

The monitor registers ``alive_strobe_i`` and ``alive_count_i`` at the port and
judges each strobe one cycle after it appears there. Strobe and counter are
delayed alike, so every interval and counter step is the one seen at the port,
and the cycles named in this section are those of the registered strobe.

For each enabled source, the first strobe after enable or after a fault arms
the monitor without a check. Each later strobe comes k cycles after the
previous one (k = 1 for consecutive cycles). It is a stall when the counter
repeats, a jump when it differs from the previous value plus the increment
(modulo 256), and early when k is below WIN_MIN. A strobe at k = WIN_MAX
passes. When no strobe has come by k = WIN_MAX + 1, an expiry is raised in that
cycle. A fault sets the source's ALIVE_STATUS bit and raises its fault source one
cycle after the cycle that shows it, which for a stall, jump or early strobe is
two cycles after that strobe at the port. The monitor re-arms at the next strobe
after the fault. A strobe at k = WIN_MAX + 1 or later is part of the expiry and
does not re-arm the source. A repeated count is a stall and never also a jump,
and an early strobe can also be a stall or a jump. ALIVE_STATUS records every
fault of the monitor whatever FAULT_ENABLE holds, and ring poisoning follows
ALIVE_STATUS alone. While a source has any
ALIVE_STATUS bit set, jobs of the rings in its POISON_RINGS field are poisoned
at admission.

Interrupts
~~~~~~~~~~

``irq_done_o`` is high while any IRQ_STATUS done bit is set with its enable.
``irq_error_o`` is high while IRQ_STATUS.error is set with its enable. The
error bit is set by every event of an enabled fault source, whatever its
class.

Resets
------

``rst_ni`` resets the whole block. While it is asserted, and until its
synchronized release two cycles later, every output is idle, ``pready`` and
every AXI valid and ready are low, and no transfer is accepted. Every register
returns to its reset value, so the host programs the block again. Because AXI4
has no write ID on W and a stale R or B beat would be taken for a new
transaction, the integration must reset the block's path through the AXI
fabric with ``rst_ni``. R or B beats with no outstanding transaction are
dropped and raise the stray AXI beat source.

The engine reset is started by CTRL.ENG_RESET and needs no help from the
fabric. It stops admission and new requests, completes every open W burst,
takes the R and B beats of every outstanding transaction, raises the faults of
the beats it has taken, waits for the codebook reads still being decoded, so
that they are counted and an uncorrectable word invalidates its bank, and then
clears the pipeline, the stream state
(reference, skip count), ring positions (DESC_CONS, CPL_PROD, prefetched
descriptors), ring ENABLE and STOPPED bits, record retries that have not been
issued, codebook loads that have not committed, a BUSY self-test and the safe
state. The bank of a dropped load is INVALID. Every other register keeps its
value, and VALID banks stay VALID. The APB port stays usable throughout.
STATUS.IN_SERVICE is low from the write until the engine is back in service,
and an APB access in the first cycle after that completes normally.

Recovery
~~~~~~~~

After either reset, for each ring the host scans its completion ring forward
from its own consumer index and expected record counter and stops at the
first slot whose record fails its CRC or counter check. It sets DESC_CONS and
REC_COUNTER to that slot's index and expected counter, resyncs the ring's
streams, and re-enables the ring. Jobs from that slot on run again, and a
record that had already been written is written again bit for bit, because it
gets the same counter. No record is lost or duplicated.

Protocol models
---------------

Two Rumur models check the read path and the checker pipeline (``make
model``). The read-path model has two streams with two IDs, one object per
two-beat burst, two bursts outstanding per ID, two staging slots, four jobs per
stream, SLVERR, gap window 1, skip limit 2 and a 16-value counter. It checks
that IDs and landing space have one owner, that every object gets exactly one
verdict, that commits follow counter order and that nothing deadlocks. It
leaves out RESYNC, the engine clear, reset and 4 KB splitting. It showed that
adding the skip count when a fetch is issued, instead of on the header beat,
locks the stream, and so does removing the forward-jump rule.

The checker-pipeline model has three stages (input, CRC loop, stream table)
and two objects per stream of one or two beats, and checks the next-header
hazard cycle by cycle. It leaves out RESYNC, the counter-check enable and the
order of landing words. It showed that a header check one stage earlier than
the table write accepts a repeated counter in the cycle after the first object
of a stream, which is why both are made in one stage. Each counterexample is a
directed test of the hd_e2e unit testbench.

Contention
----------

Where two requests meet on one register, bank, ring or stream, the outcome is
the one in the table.

================================================  ====================================================================
Requests that meet                                Outcome
================================================  ====================================================================
RW1C write and a new event on the same bit        The bit stays set
Two fault events in one cycle                     Both status bits are set. FAULT_FIRST takes the lower source number
DESC_PROD write and a descriptor prefetch         The prefetch uses the old value and sees the new one one cycle later
Codebook load and a bank in use                   The bank is INVALID at once and loads when its last job leaves
Codebook load and a weights job on that bank      The load also waits while the job waits for its codeword reads, and starts once they are done or the job is found to need none, so the job never mixes banks
Calibration write and a job using that set        The write is refused with pslverr and PROG_ERROR[6]
Self-test and ring admission                      A self-test that is a candidate is admitted first
Self-test and a load of its bank                  A queued load keeps the self-test pending. A BUSY self-test makes the load wait
Timer expiry and a PENDING or BUSY self-test      ST_OVERRUN + 1, nothing is queued
Timer expiry and a write that clears ENABLE       The expiry is taken as in any other cycle, then the timer stops
Timer expiry and an ST_INTERVAL write             The expiry is taken as in any other cycle, then the count restarts
Count clear and a new event on that count         The count reads 1
Setup register write and an expiry                The write takes effect and the self-test becomes pending with the new value
CANCEL and an expiry in one cycle                 The pending self-test is withdrawn and the expiry makes a new one pending
Record retry and later records of the ring        Later records may be written first. CPL_PROD waits for the retried one
Engine reset and a record write in flight         The write completes on the bus. Its ring position is cleared
Engine reset and a record waiting for its retry   The retry is dropped, and the host's scan finds the slot as the failed write left it
Engine reset and a codebook load                  A load that has not committed when the engine reset ends is dropped, also one started during it, and its bank is INVALID
Engine reset and a weights job                    Handled as for every job, whether the job is in its MVDR factorization, its codeword reads or its record write. The codeword reads being decoded are counted first, the record burst in flight completes on the bus, and the clear drops the job. After the recovery scan the job runs again and its record is written again bit for bit
``rst_ni`` and a weights job                      As for every job. A weights record cut off in its burst fails its CRC at the recovery scan, and the job runs again and writes the same record
DESC_CONS write during an engine reset            Taken by the usual rule, then cleared with the other ring positions when the engine reset ends
DESC_CONS write and a descriptor read in flight   R beats of the read taken two or more cycles before the write's ``pready`` are checked as usual, and later beats are discarded. A header taken that early keeps any ID, length or counter fault it raised, and the rest of its object changes nothing
RESYNC and an object of that stream in flight     An object whose header was checked before the RESYNC keeps that result. RESYNC wins over a table write in the same cycle
Two rings of equal priority                       Round-robin, starting after the ring admitted last
Admission and a write of a setting it reads       For CTRL.ENABLE, CREDIT, RANK_FRAC, RANK_FLOOR, RING_CTRL and POISON_RINGS, a job admitted in the cycle in which the write's ``pready`` is high, or later, uses the new value, and an earlier job the old one
Admission and a CPL_HOST_CONS write               The room check uses the new value from the cycle after the write's ``pready``
Arbitration and a PRIORITY write                  Arbitration is decided within one cycle from the PRIORITY values of that cycle, and the write leaves the round-robin order as it is
Admission and a calibration write to its set      A job admitted up to the first cycle of the write's access phase makes the write refused. A job admitted later uses the new coefficient, because the write is in place before the job reads the set
CB_CMD START and an admission naming that bank    A job admitted up to the cycle of the write's ``pready`` holds the bank and the load waits for it. From the next cycle a job naming the bank gets code 0x41
RING_CTRL write and a stop of that ring           A stop in the cycle before the write's ``pready`` wins. ENABLE is cleared, STOPPED is set and PRIORITY takes the written value. A stop one cycle earlier refuses a write that sets ENABLE
WEIGHTS write and a ring that is live             ENABLE and IDLE in the cycle of the write's ``pready`` decide. A write that changes WEIGHTS while ENABLE is set or IDLE is clear is refused whole (PROG_ERROR[r]), and the records of jobs in flight and of later jobs keep the old slot
WEIGHTS write that also clears ENABLE             Refused whole (PROG_ERROR[r]), because ENABLE is still set in the cycle of the write's ``pready``. ENABLE stays set and the ring runs on with the old slot
RETRY lowered while a record is retried           A record already retried at least the new RETRY times is not retried again, so its next failed write stops the ring. A retry already queued is still written
SKIP_LIMIT lowered below a skip count             The count is kept until the stream's next header beat, or the failed end of an object in flight, which caps it at the new limit and raises the resync source. A count equal to the new limit raises nothing, because the source is raised only when an object moves the count to the limit
WATCHDOG lowered below a stage's stall count      The stage trips in the cycle of the write's ``pready`` and raises the stage watchdog source once for that hang
RING_SIZE or REC_COUNTER during an engine reset   Taken by the usual rule and kept through the end of the engine reset. No record is written during the drain, so REC_COUNTER gives the counter of the ring's first record after it
Self-test setup write during an engine reset      Refused while a self-test is PENDING or BUSY, as at any other time. The clear drops a BUSY self-test, so once the engine reset ends a write is taken unless one is PENDING
================================================  ====================================================================
