=======================
Bensheim-IOCU interface
=======================

Bensheim-IOCU is an I/O coherence unit with four root-port AXI4 slave ports. It makes every device
read and write coherent with the CPU caches by snooping them over a split-transaction fabric, and it
keeps the PCIe write ordering of each port. Addresses are interleaved over four slices. Each slice
has its own set of fabric channels and its own AXI4 memory master toward the home node. Registers
are reached over APB4.

The block runs on one clock (i_clk, 575 MHz) and has one synchronous active-low reset (i_rst_n). A
line is 64 bytes and travels as one 512-bit beat on every data path. Byte i of a line is carried on
data bits 8i+7 to 8i and by bit i of every strobe and poison mask. A line address is bits 47:6 of a
byte address. The data handshake of a memory write is the cycle of its W handshake, or of its AW
handshake when that comes later.

Ports
=====

Every signal of a root port, a slice or a memory master is a vector with one element per instance.
Element p of a root-port signal belongs to port p (for example i_s_awvalid[p]), and element s of a
fabric or memory signal belongs to slice s.

Clock, reset and interrupts
---------------------------

==============  ===  =====  ==================================================================
Signal          Dir  Width  Description
==============  ===  =====  ==================================================================
i_clk           in   1      clock, every input sampled and every output launched on its rising edge
i_rst_n         in   1      synchronous reset, active low
o_irq_nonfatal  out  1      non-fatal interrupt, level
o_irq_fatal     out  1      fatal interrupt, level
==============  ===  =====  ==================================================================

bhm_top has two parameters, RD_TRK (default 128) and WR_TRK (default 64), the number of read and
write trackers per slice. Every figure of this specification is given for the defaults. The smaller
sizes at which units are laid out, 16 read and 8 write trackers among them, are used for layout
only (microarchitecture, Storage).

Root-port slaves
----------------

The four root-port slaves are AXI4 slaves with 512-bit data and 8-bit IDs. AxCACHE, AxPROT, AxQOS
and AxREGION are not present.

.. table:: Root-port slave signals (width per port)

   ===============  ===  =====  ====================================================
   Signal           Dir  Width  Description
   ===============  ===  =====  ====================================================
   i_s_awvalid      in   1      write address valid
   o_s_awready      out  1      write address ready
   i_s_awid         in   8      AWID
   i_s_awaddr       in   48     AWADDR, byte address
   i_s_awlen        in   8      AWLEN, beats minus one
   i_s_awsize       in   3      AWSIZE
   i_s_awburst      in   2      AWBURST (0 FIXED, 1 INCR, 2 WRAP)
   i_s_awlock       in   1      AWLOCK, 1 for an exclusive access
   i_s_awuser       in   20     AWUSER, PCIe attributes (see below)
   i_s_wvalid       in   1      write data valid
   o_s_wready       out  1      write data ready
   i_s_wdata        in   512    WDATA
   i_s_wstrb        in   64     WSTRB
   i_s_wlast        in   1      WLAST
   o_s_bvalid       out  1      write response valid
   i_s_bready       in   1      write response ready
   o_s_bid          out  8      BID
   o_s_bresp        out  2      BRESP (0 OKAY, 2 SLVERR, 3 DECERR)
   i_s_arvalid      in   1      read address valid
   o_s_arready      out  1      read address ready
   i_s_arid         in   8      ARID
   i_s_araddr       in   48     ARADDR, byte address
   i_s_arlen        in   8      ARLEN
   i_s_arsize       in   3      ARSIZE
   i_s_arburst      in   2      ARBURST
   i_s_arlock       in   1      ARLOCK
   i_s_aruser       in   20     ARUSER, PCIe attributes
   o_s_rvalid       out  1      read data valid
   i_s_rready       in   1      read data ready
   o_s_rid          out  8      RID
   o_s_rdata        out  512    RDATA
   o_s_rresp        out  2      RRESP (0 OKAY, 2 SLVERR, 3 DECERR)
   o_s_rlast        out  1      RLAST
   o_s_ruser        out  1      RUSER, the beat carries poisoned data
   ===============  ===  =====  ====================================================

AWUSER and ARUSER carry the PCIe attributes of the request in the same layout.

.. table:: AxUSER layout

   =====  =======  =============================================  =============================
   Bits   Field    Write (AWUSER)                                 Read (ARUSER)
   =====  =======  =============================================  =============================
   15:0   REQ_ID   requester ID, gives the requester class        requester ID, gives the class
   16     RO       relaxed ordering                               ignored
   17     IDO      ID-based ordering                              ID-based ordering
   18     NS       no snoop                                       no snoop
   19     POISON   every data byte of the burst is poisoned       ignored
   =====  =======  =============================================  =============================

Fabric channels
---------------

Each slice has five fabric channels. The outbound snoop and the inbound snoop have valid and ready.
The combined response, the snoop data and the inbound response have valid only: the receiver takes
them in the cycle they are valid.

.. table:: Fabric signals (width per slice)

   ==============  ===  =====  ==============================================================
   Signal          Dir  Width  Description
   ==============  ===  =====  ==============================================================
   o_osnp_valid    out  1      outbound snoop valid
   i_osnp_ready    in   1      outbound snoop ready
   o_osnp_type     out  2      0 SR, 1 SRI, 2 SI
   o_osnp_addr     out  42     line address
   o_osnp_tag      out  16     snoop tag
   i_cresp_valid   in   1      combined response valid
   i_cresp_resp    in   2      0 MISS, 1 CLEAN, 2 MODIFIED, 3 reserved
   i_cresp_tag     in   16     tag of the snoop answered
   i_sdata_valid   in   1      snoop data valid
   i_sdata_tag     in   16     tag of the snoop answered
   i_sdata_data    in   512    the line
   i_sdata_poison  in   64     per-byte poison of the line
   i_isnp_valid    in   1      inbound snoop valid
   o_isnp_ready    out  1      inbound snoop ready
   i_isnp_type     in   1      0 READ, 1 INVALIDATE
   i_isnp_addr     in   42     line address
   i_isnp_tag      in   8      fabric tag, returned in the answer
   o_iresp_valid   out  1      inbound response valid
   o_iresp_resp    out  1      0 MISS, 1 RELEASED
   o_iresp_tag     out  8      fabric tag of the inbound snoop answered
   ==============  ===  =====  ==============================================================

The snoop tag holds the tracker index in bits 7:0 and the tracker's generation in bits 15:8. The
fabric treats it as opaque and returns it unchanged with the response and the data beat.

Memory masters
--------------

Each slice drives one AXI4 master with 512-bit data and 8-bit IDs toward the home node. The user
signals carry one poison bit per byte.

.. table:: Memory master signals (width per slice)

   ============  ===  =====  ===================================================
   Signal        Dir  Width  Description
   ============  ===  =====  ===================================================
   o_m_awvalid   out  1      write address valid
   i_m_awready   in   1      write address ready
   o_m_awid      out  8      AWID, always 0
   o_m_awaddr    out  48     AWADDR, line aligned
   o_m_awlen     out  8      always 0
   o_m_awsize    out  3      always 6 (64 bytes)
   o_m_awburst   out  2      always INCR
   o_m_wvalid    out  1      write data valid
   i_m_wready    in   1      write data ready
   o_m_wdata     out  512    the line
   o_m_wstrb     out  64     bytes written
   o_m_wlast     out  1      always 1
   o_m_wuser     out  64     per-byte poison marks
   i_m_bvalid    in   1      write response valid
   o_m_bready    out  1      write response ready
   i_m_bid       in   8      BID, equal to the AWID
   i_m_bresp     in   2      BRESP
   o_m_arvalid   out  1      read address valid
   i_m_arready   in   1      read address ready
   o_m_arid      out  8      ARID, the read tracker index
   o_m_araddr    out  48     ARADDR, line aligned
   o_m_arlen     out  8      always 0
   o_m_arsize    out  3      always 6 (64 bytes)
   o_m_arburst   out  2      always INCR
   i_m_rvalid    in   1      read data valid
   o_m_rready    out  1      read data ready, high in every cycle outside reset but the first
   i_m_rid       in   8      RID
   i_m_rdata     in   512    the line
   i_m_rresp     in   2      RRESP
   i_m_rlast     in   1      RLAST, must be 1
   i_m_ruser     in   64     per-byte poison of the line
   ============  ===  =====  ===================================================

Register slave
--------------

The register slave is APB4 with a 12-bit address and 32-bit data. Its transfer timing and the map
are given in the register map below.

==========  ===  =====  ===========================================
Signal      Dir  Width  Description
==========  ===  =====  ===========================================
i_psel      in   1      PSEL
i_penable   in   1      PENABLE
i_pwrite    in   1      PWRITE
i_paddr     in   12     PADDR, byte address
i_pwdata    in   32     PWDATA
i_pstrb     in   4      PSTRB
i_pprot     in   3      PPROT, ignored
o_pready    out  1      PREADY
o_prdata    out  32     PRDATA
o_pslverr   out  1      PSLVERR
==========  ===  =====  ===========================================

Address decode
==============

Windows
-------

Every burst is looked up once, at its start address, in a table of 16 address windows. A window
covers the 4 KB pages from its base page to its limit page, both inclusive, where the page number
is bits 47:12 of the byte address. The enabled window with the lowest index that contains the page
is used. A good burst never crosses a 4 KB boundary, so the whole burst lies in that window.

.. table:: Window kinds

   ============  ==============================================================================
   Kind          Access
   ============  ==============================================================================
   coherent      every line is snooped, except that a request with NS set skips its snoop when
                 the window honours NS
   non-snooped   no line is snooped, memory is accessed directly
   blocked       DECERR
   (no window)   DECERR
   ============  ==============================================================================

A request that skips its snoop (non-snooped window, or NS honoured) is called a non-snooped request
below. The bridge does not keep CPU caches coherent with such lines. Software must keep CPU copies
of them clean or absent.

Slice selection
---------------

A line is handled by slice slice_of(L), where L is the 42-bit line address (byte address bits
47:6). The two slice bits are an exclusive-or fold of L bits 31:0 in 2-bit groups::

   slice[0] = L[0] ^ L[2] ^ L[4] ^ ... ^ L[30]    (byte address bits 6, 8, ..., 36)
   slice[1] = L[1] ^ L[3] ^ L[5] ^ ... ^ L[31]    (byte address bits 7, 9, ..., 37)

Byte address bits 47:38 do not affect the slice. Four consecutive lines of an aligned 256-byte
block go to four different slices. The slice of a line decides which fabric channels carry its
snoops and which memory master reads and writes it.

Requester class
---------------

The requester class is a 3-bit exclusive-or fold of the 16-bit requester ID R in 3-bit groups::

   class[0] = R[0] ^ R[3] ^ R[6] ^ R[9]  ^ R[12] ^ R[15]
   class[1] = R[1] ^ R[4] ^ R[7] ^ R[10] ^ R[13]
   class[2] = R[2] ^ R[5] ^ R[8] ^ R[11] ^ R[14]

Two requesters in one class are ordered against each other as if they were one requester. This is
always allowed by the ID-based ordering rules.

Root-port behaviour
===================

Bursts and lines
----------------

A port splits every burst into the 64-byte lines it touches. Each line is a separate coherent
transaction. For a burst of N = AxLEN + 1 beats of S = 2^AxSIZE bytes at start address A:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Burst
     - Lines touched
   * - INCR
     - From the line of A to the line of the last byte, Aligned(A, S) + N * S - 1, where
       Aligned(A, S) is A rounded down to a multiple of S. The first beat transfers the bytes from
       A to the end of its S-byte container. Every later beat transfers a whole container.
   * - WRAP
     - Every line of the wrap container, which is N * S bytes aligned to N * S. A container smaller
       than a line lies in one line.
   * - FIXED
     - The one line of A. Every beat addresses the same bytes.

A good burst touches at most 64 lines. The active byte lanes of a beat are the bytes its address
and size select, as AXI4 defines them.

A write line gathers the beats of its burst that touch it, narrow and unaligned beats included. A
byte of the line is written when some beat addressed it on an active lane with its WSTRB bit set.
WSTRB bits of inactive lanes are ignored. When several beats write one byte (possible only in a
FIXED burst), the last beat's value is used. A line whose 64 bytes are all written is a full line.
Any other line, including one with no byte written, is a partial line.

A read returns each beat's active lanes from the value of its line. The other lanes of RDATA are
undefined. RUSER of a beat is the OR of the poison bits of its active bytes.

The order in which the lines of one burst become visible, and the order in which they are fetched,
is free. Every ordering rule below treats a burst as a group of lines that all share the burst's
place in its port's order.

W beats can be accepted before their burst's AW handshake, as AXI4 allows. WREADY is low while the
port cannot take a beat, for example while it waits for room in the slice queues. No line of a
write burst becomes visible before the burst's last W beat has been accepted.

Checks
------

A port checks every burst at its AW or AR handshake, in the order of the table. The first check
that fails decides the response and the single record. A burst that fails a check never reaches a
slice, takes no place in the port's write order and does not touch memory. Its write data beats
are accepted and dropped. A failed read burst returns AxLEN + 1 beats with the error code and zero
data.

.. list-table::
   :header-rows: 1
   :widths: 6 54 12 14

   * - Order
     - Condition
     - Response
     - Record
   * - 1
     - A burst that AXI4 forbids: AxBURST 3, AxSIZE above 6, a WRAP burst whose length is not 2, 4,
       8 or 16 beats or whose start address is not aligned to the beat size, or a FIXED burst longer
       than 16 beats
     - SLVERR
     - ILLEGAL
   * - 2
     - An INCR burst whose first and last byte lie in different 4 KB pages
     - SLVERR
     - CROSS_4K
   * - 3
     - No enabled window contains the start address, or the window is blocked
     - DECERR
     - DECODE
   * - 4
     - A FIXED burst, or AxLOCK set, in a coherent window (whatever NS)
     - SLVERR
     - FIXED_EXCL
   * - 5
     - A write with AWUSER.POISON set while the poison policy is fatal
     - SLVERR
     - WPOISON, fatal

A write burst that passes these checks is checked once more when its last beat arrives. The port
takes exactly AWLEN + 1 beats for the burst. When WLAST is not set on exactly the last of them, the
burst is aborted: no line of it is written, it gets SLVERR and a WLAST record. Beats that follow
belong to the next burst.

A write with AWUSER.POISON set under the forward policy is performed. Every byte it writes is
marked poisoned in memory. It gets SLVERR and a WPOISON record. When such a burst is also aborted
it logs both records.

Outside coherent windows AxLOCK is ignored. An exclusive access there is performed as a normal
access and answered OKAY, never EXOKAY.

Responses
---------

A write burst gets one B when every line of it has completed. BRESP is OKAY when the burst passed
every check, is not poisoned and every line of it completed OKAY. Otherwise it is an error code.
When the lines of a burst fail with different codes, BRESP is one of those codes, and which one is
free. A poisoned burst (forward policy) gets SLVERR or the DECERR of a failed line. When BVALID is
asserted for a burst that completed OKAY, every line of it is visible to every observer.

A read burst returns AxLEN + 1 R beats with RLAST on the last. RRESP of a beat is the code of its
line. A line that completes with an error returns zero data and RUSER 0 on its beats.

B responses of one ID are returned in AW order, and read bursts of one ID in AR order without
interleaving. Responses of different IDs have no order between them, and R beats of bursts with
different IDs can interleave at line boundaries. B and R have no order between them.

Outstanding limits
------------------

.. table:: Per-port limits

   ==============  =====  ========================================================================
   Table           Size   Outstanding
   ==============  =====  ========================================================================
   write bursts    64     from the AW handshake to the B handshake
   read bursts     64     from the AR handshake to the handshake of the last R beat
   write lines     256    from the AW handshake until the line has completed and it and every
                          older write line of the port have been counted (see Ordering)
   read lines      256    from the AR handshake to the handshake of the line's last R beat
   ==============  =====  ========================================================================

A burst failed by a check takes a burst entry and, for a read, one read line entry. The tables are
filled from the port's input stage, which holds up to two accepted bursts of each direction, and an
entry is freed when its response enters the port's output registers (a write burst with its B, a
read burst with its last R beat, a read line when it enters the two-line buffer ahead of the R
register). A port therefore has at most 67 bursts of each direction outstanding, and at most 256
write lines and 259 read lines plus the lines of the bursts in its input stage. When a table cannot
take the next burst, the port holds AWREADY or ARREADY low until entries are freed. Write burst
entries are freed in acceptance order, so a port can stall before a table is full. Other ports are
not affected.

Line transactions
=================

A slice serves one request at a time on each line. A request to a line that another request of the
slice is using waits in that line's waiter set and is served later (see Requests that meet). The
request being served is the line's active request.

Writes
------

A write line is served as follows:

1. A non-snooped write is owned at once. A write elected on a line that the bridge holds is owned
   at once by handover, without a snoop and with no CPU line held (see Requests that meet, Hold and
   handover). Any other full line issues SI and any other partial line issues SRI.
2. MISS makes the bridge the owner. MODIFIED makes it the owner and delivers the CPU's line, which
   the bridge keeps with its poison marks. CLEAN is illegal and fails the line (see Errors).
3. The owned write waits for its commit (see Ordering). A committed write is the line's value for
   every later observer.
4. At commit the line is written to memory at once:

   - A full line is written alone with all strobes, and a CPU line held for it is dropped, so the
     line is never written twice.
   - A partial line with a CPU line held is written as one merged full line, device bytes over the
     CPU line, with all strobes.
   - A partial line without a CPU line is written with the device strobes.

5. The line completes when its memory B arrives. The B code is the line's code.

The poison marks of a written line are merged like its data. A device byte is marked when its
write is poisoned and unmarked otherwise, and a CPU byte keeps the mark it was delivered with. A
CPU line delivered with poison marks is no fault of the device request, so nothing is logged for
it.

An owned write that has not committed can lose its ownership by a release. A release happens when
an inbound snoop reaches the line, and when a request of the same line waits that the write must
yield to (see Requests that meet). A released write first writes a held CPU line back to memory (a
refresh, all strobes), keeps its device bytes, and acquires the line again through the waiter set.
It stays its line's active request until that refresh has completed its data handshake. A write
released by an inbound snoop acquires the line again with a new SI or SRI. A write that yields
leaves the bridge's hold on the line to the next request, so it normally takes the line back by
handover. A write that is aborted or fails writes a held CPU line back in the same way before it
completes.

Reads
-----

A read line is served as follows:

1. A non-snooped read issues the memory read alone. So does a read whose ordering point has passed
   and that is elected on a line that the bridge holds (see Requests that meet, Hold and handover).
   Any other read issues SR. When speculation is enabled (CTRL.SPEC_EN, sampled at the AR
   handshake) the memory read is issued with the SR as a speculative read. Otherwise it is issued
   after MISS or CLEAN.
2. MISS or CLEAN uses the memory data. MODIFIED uses the snoop data, discards the memory data, and
   writes the line to memory as a refresh with all strobes and the snoop data's poison marks.
3. The read stops being its line's active request when its SR is answered MISS or CLEAN, or when
   it issues the memory read alone, while its memory read may still be outstanding. After MODIFIED
   it stops when the refresh has completed its data handshake. The line's next request is elected
   at that point (see Requests that meet).
4. From its fetch until it is returned, the read watches its line.
5. The read is returned when its data is held, it is next in its ID's order, and its ordering
   point has passed (see Ordering). A read whose watch has fired is not returned but fetched again
   from step 1. It keeps its age in the election, and the second fetch is returned without a watch.
6. A read is fetched again at most once. The second fetch starts after the read's ordering point
   has passed and no later than the cycle in which the read would otherwise be returned, so it can
   begin while the read still waits for the earlier reads of its ID. When the memory read of the
   first fetch is still outstanding, the second fetch waits for its return, so a read never has
   two memory reads outstanding and its ARID is never reused early.
7. A read that has failed (a snoop timeout or a memory error, see Errors) is returned with its
   error code whether or not its watch has fired, and is never fetched again.

The watch fires on an inbound INVALIDATE to the line. It also fires when a bridge write of any port
gains ownership of the line (a reacquire or a handover included) while the read's ordering point
has not yet passed. A read whose ordering point has passed when a write gains its line is not
fetched again.
The value it fetched, or is still fetching from memory, is a value that the line held at an instant
after its ordering point, because every change of the line before that instant would have fired the
watch. The slice may judge the ordering point later than it passes (from a delayed copy of the
port's head, or for an IDO read against every older write of its port), and a read marked for that
reason is only fetched again.

A non-snooped read whose ordering point has not passed when it is issued is fetched with its watch
already fired, so the data it returns is always fetched after its ordering point.

Ordering
========

Writes
------

Every write line that passed the checks takes the next place in its port's write order. A write
is counted when it has committed. A non-snooped write is counted only once its memory data
handshake has completed, because agents reach such a line in memory directly. A write line that
fails or is aborted is counted when it fails or is aborted.

A write line commits when it is owned, its burst has been validated (the last beat arrived with a
correct WLAST), and the rule of its port mode holds. The mode and the attributes are those sampled
at its AW handshake.

.. table:: Write commit rules

   ==========  =====================================================================
   Mode        A write commits when owned, validated, and
   ==========  =====================================================================
   STRICT      every older write of the port has been counted
   RO          a write with RO set waits for nothing, any other write as in STRICT
   RO_IDO      a write with RO set waits for nothing, a write with IDO set waits for
               every older write of its requester class, any other write as in STRICT
   ==========  =====================================================================

A port commits at most one write per cycle. There is no ordering between the writes of different
ports.

Reads
-----

A read is ordered after every write of its port that passed the checks and whose AW handshake
completed in an earlier cycle or in the same cycle as the read's AR handshake. Its ordering point
has passed when all of those writes have been counted. In RO_IDO mode a read with ARUSER.IDO set is
ordered only after those writes of its requester class. RO does not relax a read.

The root port must present a write's AW no later than any read that follows it.

Each line of a read returns the value of the line at one instant that lies after its ordering
point has passed and before its first R beat. Every read line takes its instant independently, the
lines of one burst included, so a line can return an older value than a line returned before it.
The mode of a read is the one sampled at its AR handshake.

Non-snooped streams
-------------------

Because a non-snooped write counts only at its data handshake, a later write or read of its port
that is ordered after it waits for that handshake. A port streaming ordered non-snooped writes
therefore runs well below line rate.

Fabric protocol
===============

Snoops and responses
--------------------

The bridge issues three outbound snoops:

==========  =================================================================================
Snoop       Meaning
==========  =================================================================================
SR          snoop read for a device read, the bridge takes no ownership
SRI         snoop read and invalidate for a partial device write, the bridge becomes owner
SI          snoop invalidate for a full-line device write, the bridge becomes owner
==========  =================================================================================

Each snoop gets exactly one combined response. MODIFIED is followed by one snoop data beat with the
same tag, in the response's cycle or later. The bridge pairs them by tag and also accepts the data
beat before its response.

.. list-table:: Response combinations
   :header-rows: 1
   :widths: 10 30 30 30

   * - Snoop
     - MISS
     - CLEAN
     - MODIFIED with data
   * - SR
     - legal, memory data returned
     - legal, memory data returned
     - legal, snoop data returned, memory refreshed
   * - SRI
     - legal, the bridge owns the line
     - illegal, the line fails
     - legal, the bridge owns the line, device bytes are merged over it
   * - SI
     - legal, the bridge owns the line
     - illegal, the line fails
     - legal, the bridge owns the line, the CPU line is kept until commit and then dropped

The combinations follow the snoop results that *Root Complex Snooping of the Front-Side Bus* lists
for the 0-byte Memory Read and the 0-byte Memory Read and Invalidate of a root complex (section on
snooping for device adapter accesses). There a hit on an unmodified line in answer to an
invalidating snoop is a result that cannot occur, and a modified hit turns the snoop into a
full-line transfer that also refreshes memory. The snoop-stall result of the front-side bus has no
counterpart, because the fabric simply answers later.

The following are faults. Each is logged and has no other effect unless stated.

- A response with the reserved code 3 (ILLEGAL). The snoop then times out unless a legal response
  follows.
- A response or data beat whose tag belongs to no live snoop, carries an old generation, or
  repeats an answer already taken (STRAY).
- A data beat for a snoop answered MISS or CLEAN (STRAY).
- CLEAN on SRI or SI (CLEAN_INV). The line fails with SLVERR and is not written.
- MODIFIED without its data beat, or no response at all. The snoop times out.

Tags and generations
--------------------

A snoop tag is {generation, tracker}. A tracker has at most one snoop outstanding. Its 8-bit
generation advances each time it issues a snoop, so a tag repeats only after the tracker has issued
256 snoops. A snoop is live from its snoop handshake until it has been
answered, or, after a timeout, until its quarantine ends. A duplicate or late answer is recognized
as stray when it arrives within the bound of fabric rule 5 and its tracker has not issued 256
further snoops.

Fabric rules
------------

The bridge relies on these rules. The fabric model of the testbench must implement them. The
document *Protocol models* names the rules that each protocol model needs and what the models leave
out.

1. A snoop is ordered at its snoop handshake against every agent request and write-back to its
   line. MISS and CLEAN mean that memory holds the line's current data. An agent that is writing
   the line back answers MODIFIED for it until the home node has accepted the write-back. Once an
   agent has answered MODIFIED from a pending write-back, that write-back is cancelled, or it was
   accepted by the home node before the answer reaches the bridge.
2. A bridge memory write is ordered at the home node when its W data handshake completes (or its AW
   handshake, if that comes later), and every later request to the line sees it. B only reports the
   outcome. A bridge memory read returns data no older than the line as ordered at the read's AR
   handshake.
3. After the bridge gains a line with SRI or SI, or receives MODIFIED data for an SR, the fabric
   sends it an inbound snoop before it serves any agent's request for that line, and waits for the
   answer. After any SR, the fabric also sends an inbound INVALIDATE before it grants the line to
   an agent for writing, unless the bridge has answered an inbound INVALIDATE to the line since
   that SR. An answered inbound READ does not end this duty, because a read that holds data still
   watches its line.
4. Agents answer outbound snoops without waiting for their own requests.
5. Every response and data beat, including a duplicate or a late one, arrives within 1,024 cycles
   of its snoop's handshake.
6. While an inbound snoop to a line is unanswered, the fabric answers and orders an outbound snoop
   from the bridge to that line without waiting for the inbound answer.
7. The fabric observes a slice's inbound responses and outbound snoops in the order the slice sent
   them (a response when it is valid, a snoop at its handshake).
8. The fabric has at most one inbound snoop outstanding per line. It sends the next inbound snoop
   to a line only after the previous one has been answered.

Inbound snoops
--------------

The fabric sends an inbound snoop for a line the bridge may hold, and it may send one for any
line. Both answers tell the fabric that the bridge holds neither ownership nor a modified copy of
the line and that memory holds its current data. RELEASED is given when the snoop found a write
that owned the line, MISS otherwise. READ and INVALIDATE are answered alike, except that
INVALIDATE fires the watch of the reads of the line, so after an INVALIDATE the bridge holds no
copy at all.

The answer depends on the state of the line in its slice when the slice looks the snoop up, a few
cycles after its handshake. Where the state changes around that time, either answer can be given,
so a fabric model must accept MISS and RELEASED alike.

.. list-table:: Inbound snoop answers
   :header-rows: 1
   :widths: 45 55

   * - State of the line in the slice
     - Answer
   * - no active request (only waiting requests, or none)
     - MISS at once
   * - active request that has not yet issued its outbound snoop
     - MISS at once, or as the next row when the snoop is issued while the inbound snoop is looked
       up. A MISS always reaches the fabric before that snoop.
   * - outbound snoop outstanding (from its handshake to its answer)
     - wait for the answer, then decide again
   * - read whose snoop has been answered, or that skips its snoop, no refresh outstanding
     - MISS at once
   * - read with a refresh write not yet through its data handshake
     - MISS after the refresh's data handshake
   * - write that skips its snoop (the fabric never granted the line)
     - MISS at once
   * - write owned, not committed
     - release (see below)
   * - write committed, its memory write not yet through its data handshake
     - RELEASED after the write's data handshake
   * - write failed or aborted, writing back a held CPU line
     - MISS after that write's data handshake
   * - request in quarantine after a snoop timeout
     - MISS after the quarantine has ended and any refresh it started has completed its data
       handshake

A release is an atomic test in the port's ordering logic. It is refused exactly when the write has
committed or commits in that cycle, so a release and a commit never both happen. When it is
granted, a held CPU line is written back, RELEASED is answered after that write's data handshake
(at once when no CPU line is held), and the write acquires the line again later. When it is
refused, the write has committed and is answered as a committed write.

An owned write at its port's commit head that is validated commits at once, so the line at the
commit head is the only one whose answer waits for the ordering logic. Every other wait is for an
outbound snoop answer or a memory data handshake.

An answer reaches the fabric before any outbound snoop that the slice sends for the same line after
deciding it. The line therefore elects no request while an answer to one of its inbound snoops waits
to be sent, so a released write snoops again only after its RELEASED has been sent. The bridge's
hold on a line is not used while an inbound snoop to the line is queued, being looked up, waiting on
the active request or answered and not yet sent, and the elected request then snoops (see Requests
that meet, Hold and handover).

Each slice queues up to 16 inbound snoops. o_isnp_ready is low only while the queue is full,
during reset and in the first cycle after it. Answers are not returned in the order the snoops
arrived.

An answer that a write gives after a memory data handshake (RELEASED after a write-back or the
refresh of a released write, MISS after the refresh of a failed or aborted write) is valid no more
than 18 cycles after that handshake, the later of the write's AW and W handshakes, however many
other inbound snoops arrive meanwhile. While such an answer waits to be sent, the slice looks up no
further inbound snoop, so a stream of snoops that are answered MISS at once cannot hold it back.

Snoop timeout and quarantine
----------------------------

A snoop times out when its complete answer (the response, and for MODIFIED also the data) has not
arrived T cycles after its snoop handshake. T is TIMEOUT.CYCLES (64 to 512), sampled when the
request was accepted. The slice declares the timeout no earlier than T and no later than T + 256
cycles after the handshake. An answer that completes before the declaration is taken as the
answer, so one that completes after T cycles may be taken or treated as late. At the declaration
the line fails at once with SLVERR and a TIMEOUT record. A failed write line is not written.

The request then stays the line's active request in quarantine. The quarantine lasts at least
until both of these hold: the response bound of fabric rule 5 has passed since the snoop
handshake, and the speculative memory read, if one was issued, has returned. It ends no more than
16 cycles after the later of the two, so it does not depend on T. During the quarantine a late
MODIFIED with its data is written to memory as a refresh
(the CPU line alone, never merged with device bytes), and a late MISS or CLEAN is dropped. Neither
is logged. An answer after the quarantine is stray.

Home node and memory
====================

The memory master of a slice issues only single-beat INCR transfers of one whole line. Memory
requests:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Request
     - Contents
   * - line read
     - ARID is the read tracker index (0 to 127). At most one read per ARID is outstanding, so R
       may return in any order. A speculative read is presented no earlier than the cycle after the
       snoop handshake of its SR, and in that cycle when no other read waits on the channel. It is
       the only read issued before its snoop is answered. A non-snooped read and a read that takes
       a line held by the bridge (see Requests that meet, Hold and handover) issue their line read
       without a snoop.
   * - write-back
     - a committed device write, with the device strobes or all strobes for a merged line
   * - refresh
     - a CPU line from MODIFIED data (after an SR, a release, an abort, a failure or a late answer),
       all strobes

Every write uses AWID 0, and the home node must return B in issue order. AW and W of one write may
be presented in either order, as AXI4 allows.

WUSER carries the poison marks of the written bytes. The home node stores a byte with its mark and
returns the mark in RUSER when the byte is read. Poisoned bytes reach memory only with their mark.

The home node answers OKAY, SLVERR or DECERR, never EXOKAY. RREADY is high in every cycle outside
reset but the first, and BREADY can be low. The memory data of a read answered MODIFIED is
discarded. An error response to such a read is still logged (MEM_SLVERR or MEM_DECERR) but does not
change the device response, and poison in it is not reported.

Requests that meet
==================

Within a slice the requests to one line are served one at a time. The active request of a line
leaves it when it is freed, when it is released or yields, and when it is a read whose SR was
answered MISS or CLEAN, whose refresh after MODIFIED has completed its data handshake, or that has
issued its memory read alone. The line's waiter set then elects the next active request.

Election
--------

The election takes the oldest request of the first group that has one:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Group
     - Waiting requests
   * - 1
     - writes at their port's commit head, and reads that have waited YIELD_LIMIT cycles
   * - 2
     - every other waiting request

YIELD_LIMIT is 256 cycles. A read's wait is counted from the cycle it joined the waiter set, and
starts again when it rejoins after a refetch. Age is the order in which the requests reached the
slice. A read that is fetched again, and a write that was released or yielded, keeps its age. A
released or yielded write is elected again as soon as its line has no active request (an early
reacquire), not only once it is its port's commit head, so its reacquire overlaps its wait for
commit. A released write takes part only once its RELEASED answer has been sent, and a line elects
nobody while an answer to one of its inbound snoops waits to be sent (see Inbound snoops). A read
that is fetched again rejoins its line as a new request would, ahead of new requests, so it becomes
active at once on a line without an active request.

While the bridge holds the line and the hold can be used (see Hold and handover), a read whose
ordering point has not passed is passed over as long as another request of the line can be
elected. Its SR would end the hold, so a write that yielded to a read would have to snoop again,
and a timeout of that SR would keep the write waiting through a quarantine. The read cannot be
returned before its ordering point in any case.

Yield
-----

An owned write that has not committed yields (it is released without an inbound snoop) when a
request of its line waits that is either a write at its port's commit head, or a read whose ordering
point has passed and that has waited YIELD_LIMIT cycles. A write at its port's commit head never
yields to a read. A waiting read whose ordering point is still ahead never makes a write yield,
because data fetched before that point would have to be fetched again once the write owns the line
again. A write that is not its port's commit head never makes another write yield, so two such
writes never take a line from each other. A read that caused a yield ranks in group 1 of the
election, so the yielding write, which is not a commit head, is elected only after that read. A
port whose commit head is held up therefore keeps the lines it owns ahead of its head until a read
of one of them has waited YIELD_LIMIT cycles.

A yielding write keeps the bridge's hold on its line and passes it on (see Hold and handover). A
commit head that it yields to owns the line by handover. A read that it yields to reads memory
without a snoop and leaves the line at once, and the write then takes the line back by handover.
That read never snoops, so it can neither time out nor keep the write waiting through a
quarantine, and the yield costs no snoop. Only an inbound snoop to the line around the yield ends
the hold, and the requests of the line then snoop as after a release.

Hold and handover
-----------------

The bridge holds a line from the MISS or MODIFIED answer that makes a write its owner. The hold ends
when the slice answers an inbound snoop to the line (Fabric rules, rule 3), when a read elected with
it issues SR, and when the line is left with no request waiting. While the bridge holds a line and
has no CPU line of it still to write back, memory holds the line's current value and no agent has a
copy. The hold therefore passes from the line's active request to the request that the election
picks next when the active request leaves:

- a write freed after its commit or its abort, at its memory write's data handshake,
- a write that yields, when its release is granted, or after the data handshake of the refresh of
  a held CPU line,
- a read that was elected with the hold and has issued its memory read alone.

.. list-table:: Request elected while the bridge holds the line
   :header-rows: 1
   :widths: 35 65

   * - Request
     - Service
   * - write
     - Owned at once, without SI or SRI and with no CPU line held (a handover). It then holds the
       line.
   * - read whose ordering point has passed
     - Issues its memory read alone and leaves the line at once, as a read answered MISS. The hold
       passes to the next election.
   * - read whose ordering point has not passed (elected only when no other request can be, see
       Election)
     - Issues SR. The hold ends.

The memory read of a read elected with the hold is issued at its election, with speculation
enabled or not, and the read watches its line as after any other fetch. A read whose ordering point
has not passed must issue SR, because its watch relies on the INVALIDATE that the fabric owes after
an SR (rule 3). Without that SR an agent could read the line once the hold has ended, then be
granted it for writing without an inbound INVALIDATE, and the read would return a value older than
its ordering point. A read whose ordering point has passed may return any value that the line holds
after its election, so it needs no snoop.

A chain of writes to one line therefore costs one snoop, whatever the reads with a passed ordering
point that meet it. A handover counts as gaining ownership for the watch of the line's reads (see
Line transactions, Reads).

.. list-table:: When the hold is not used
   :header-rows: 1
   :widths: 55 45

   * - Case
     - The next request of the line
   * - no request of the line waits when the holder leaves
     - snoops when it arrives, because the hold ends
   * - the leaving write failed (CLEAN on SRI or SI, or a snoop timeout), was in quarantine, or
       skipped its snoop
     - snoops, because such a write never holds its line
   * - the leaving write was released by an inbound snoop
     - snoops, because the answer to that snoop ends the hold
   * - an inbound snoop to the line is queued, being looked up, waiting on the active request, or
       answered with its answer not yet sent
     - issues SI, SRI or SR once the answer has been sent, because the answer ends the hold

Outcomes
--------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - two ports write one line
     - The writes take effect one after the other, each with all its bytes at once. Their order is
       free, and every observer sees the same order.
   * - two writes of one port to one line
     - In the order of the port when the mode orders the younger after the older, otherwise free.
   * - a read behind an older write of its port that orders it (see Ordering, Reads)
     - The read returns the write's bytes, or those of a later write, unless the write failed.
   * - a read and a write of its port that does not order it (a younger write, or for an IDO read an
       older write of another requester class)
     - Free. The read returns the line without or with the whole write, never part of it.
   * - a read and a write of different ports, or a device request and an agent access
     - Free, within the rule that a read returns the line's value at one instant after its
       ordering point.
   * - a read waiting for a line owned by a write that has not committed
     - If the read's ordering point has passed, it has waited YIELD_LIMIT cycles, and the write is
       not its port's commit head and does not commit first, the write yields and the read is
       served ahead of it, without its bytes. The read then issues no snoop unless an inbound snoop
       to the line ends the hold. Otherwise the read waits until the write has completed or lost
       the line for another reason.
   * - a request elected after a write that held the line, the write freed after its commit or
       yielding
     - A write owns the line by handover, and a read whose ordering point has passed reads memory
       without a snoop, unless a case of the table above applies. Two writes take effect in the
       order of their commits.
   * - inbound snoop while the bridge's outbound snoop to the line is outstanding
     - The bridge answers the inbound snoop after its outbound snoop is answered. The fabric
       answers the outbound snoop first (rule 6).
   * - inbound snoop while the owning write commits
     - Either the release is granted (the agent sees the line without the write, and the write
       commits later) or it is refused (the agent sees the write). Both are answered RELEASED.
   * - inbound INVALIDATE while a read of the line has been fetched and not returned
     - The read is fetched again and returns data fetched after its ordering point.
   * - ownership gained by a bridge write while a read of the line has been fetched and not
       returned, its memory data possibly still outstanding
     - If the read's ordering point has not passed, the read is fetched again and returns data
       fetched after its ordering point. If it has passed, the read returns the value it fetched,
       with or without the write, and the write can complete before the read returns.
   * - full-line write answered MODIFIED
     - The CPU line is dropped at commit, or written back when the write is released, yields, is
       aborted or fails.
   * - partial write answered MODIFIED
     - One merged full line is written at commit.
   * - new request to a line in quarantine
     - It waits until the quarantine ends.
   * - several ports waiting for one line
     - Served in the election order above. Which port goes first is free, and every request
       completes within the completion bound, or under heavier load within its contention bound.
   * - write with a released device line and a later reacquire answered MODIFIED
     - The new CPU line is kept and merged or dropped as for a first acquisition.
   * - reads and writes of one port to one slice
     - They travel in separate queues. A read waits for a write only by the ordering rules.
   * - ports competing for the trackers of one slice
     - The slice takes the heads of the ports' read and write queues round-robin and skips a head
       that cannot be placed. Every port keeps one write tracker and four read trackers of every
       slice for itself, and no port holds more than 24 write trackers or 64 read trackers of one
       slice, so a stalled port cannot stop the others.
   * - memory writes of one slice
     - A write that an inbound snoop waits for can pass the slice's writes that the memory master
       has not yet presented on AW, and the writes already presented stay ahead of it. Otherwise
       the order of writes to different lines is free.

Completion bound
----------------

Every request completes within its snoop timeout T plus 2,000 cycles (the completion bound). A
write is timed from the later of its AW handshake and its last W handshake to BVALID, and a read
from its AR handshake to the RVALID of its last beat. The bound holds for every request, in runs of
any length, under the conditions of use of the block:

- The root ports keep BREADY and RREADY high.
- Faults are injected at no more than one per 100 requests. Port faults, fabric faults and memory
  errors count alike.
- The fabric keeps its rules and gives every outbound snoop that no fault touches its complete
  answer within 64 cycles of the snoop handshake (the planned round trip of 40 cycles with up to 24
  cycles of jitter).
- The home node returns R 160 cycles after the AR handshake, returns B within 160 cycles of the
  data handshake, and accepts writes without lasting backpressure.
- The CPU agents load and store the device's lines no more heavily than eight agents with one
  access each at a time, spread together with the device requests over at least 1,024 lines.

Contention bound
----------------

Heavier load is outside the completion bound. Under strict ordering the writes of a port commit
one after another, and while agents take every owned line that is not a commit head, each commit
waits for a fresh acquisition of its line. A port can hold 256 uncommitted write lines, so its
youngest write can wait for hundreds of such steps whatever the election does. Under any load, within
the limits given under Not bounded below, every request therefore completes within its contention
bound L:

::

   L = T + 2,000 + E + (n_order + n_line) × C + R + k × F + 16 × i

A testbench computes L for every request from the counts below and from the maxima of its own
environment models.

.. list-table:: Environment maxima
   :header-rows: 1
   :widths: 12 88

   * - Name
     - Counts
   * - T
     - TIMEOUT.CYCLES as sampled for the request
   * - S
     - the longest time from the cycle in which a slice presents an outbound snoop to its complete
       answer (response and, for MODIFIED, data), i_osnp_ready low included, over the snoops that no
       fault touches
   * - M
     - the longest memory round trip, AR handshake to R or data handshake to B
   * - w
     - the longest run of cycles in which the home node keeps i_m_awready or i_m_wready low while
       a write is presented
   * - W
     - 8 × (w + 1), the longest wait of a memory write for its data handshake, because at most
       eight writes of the slice (the memory master's queues and registers) are ahead of it

.. list-table:: Terms of the contention bound
   :header-rows: 1
   :widths: 22 26 52

   * - Term
     - Value
     - Reason
   * - T + 2,000
     - completion bound
     - The request's own path: placement, its own snoop and memory access, its response, and its
       own timeout if its snoop is faulted.
   * - E
     - max(0, S − 64) + max(0, M − 160) + W
     - The request's own snoop and memory round trip beyond those of the completion bound, and
       the wait for its own memory write.
   * - n_order × C
     - one step per write
     - Each write that the request waits for commits only after the writes it waits for in turn.
       Agents can take its line at any time before it becomes its port's commit head, so it may
       need one acquisition after that. From then on it is in group 1 of the election and an owned
       commit head commits at once, so it needs no second one.
   * - n_line × C
     - one step per request
     - Each request elected ahead of the request, or ahead of a write that it waits for, holds
       that line for one acquisition and leaves it after at most one memory write.
   * - R
     - 2 × YIELD_LIMIT + S + M + 64 for a read, 0 for a write
     - A read ranks in group 2 until it has waited YIELD_LIMIT cycles, so younger commit heads
       and reads can be elected ahead of it until then, and an owned write yields to it only then.
       The wait starts again after a refetch, which costs one more fetch. A read is fetched again
       at most once.
   * - k × F
     - F = 1,040, or 16 cycles after the return of the speculative memory read when that comes
       later than 1,024 cycles after the snoop handshake
     - A faulted snoop holds its line until its quarantine ends, no more than 16 cycles after
       the response bound of fabric rule 5 (1,024 cycles after the snoop handshake) and the
       return of its speculative read. The timeout is declared earlier, no later than T + 256
       cycles after the handshake, so a write that fails this way is counted for its port's order
       within the same time.
   * - 16 × i
     - 16 cycles per inbound snoop
     - A line elects no request while an inbound snoop to it is looked up and its answer waits
       to be sent (see Inbound snoops).

The step C is the time from the cycle in which a request of the line becomes the one that the
election picks next to the cycle in which it owns the line and, as a commit head, commits:

.. list-table:: One step of a line under contention
   :header-rows: 1
   :widths: 70 30

   * - Part
     - Cycles
   * - the leaving request: yield check and release round trip through the ordering logic, or
       write-back pick of a committed write
     - 16
   * - data handshake of the leaving request's memory write (write-back, or refresh of a held CPU
       line)
     - W
   * - the answer of an inbound snoop waiting for that handshake, sent before the line elects
     - 18
   * - election and outbound snoop issue
     - 10
   * - outbound snoop round trip
     - S
   * - result to owned report, and the commit round trip through the ordering logic
     - 12
   * - picks shared with the slice's other trackers
     - 8
   * - C
     - S + W + 64

The counts are taken for each line X of a burst, and the burst's L is the largest L of its lines.

- n_order is the number of writes of the port that X waits for and that have not been counted at
  its acceptance, directly or through a write that it waits for. A write under STRICT, or without
  RO under RO or RO_IDO, waits for every older write. A write with IDO set under RO_IDO waits for
  the older writes of its requester class. A write with RO set waits for none. A read waits for
  the writes that order it (see Ordering, Reads). A testbench may count every such write that has
  not had its B, which can only raise L.
- n_line is the number of requests of the slice that can be elected ahead of X on its line, and
  ahead of each write counted in n_order on that write's line. These are the requests of the line
  that reach the slice before X (or before that write) and have not left the line by then, and one
  more for the request that holds the line when X or the write enters group 1 of the election (as
  a commit head, or as a read that has waited YIELD_LIMIT cycles). A read counts twice, because a
  read that is fetched again rejoins its line ahead of new requests. A testbench that sees only
  the ports counts every request of the line that is outstanding when X is accepted, and every
  request of the line that another port accepts while X is outstanding. The second count can only
  raise L, because a request accepted later can be elected ahead only when it reaches the slice
  first.
- k is the number of faulted snoops ahead: the snoops of the lines counted above, live or in
  quarantine while X is outstanding, that time out or whose complete answer comes later than S.
- i is the number of inbound snoops to the lines counted above while X is outstanding.

When X cannot be placed at once because no tracker of its kind is left for it (its port holds 24
write or 64 read trackers of the slice, or the slice's free trackers are kept for the other ports),
it is placed once the trackers held ahead of it are freed. Its L is then counted from the cycle in
which every line of its port and kind in that slice that was outstanding at its acceptance has
completed, with n_order and n_line counted at that cycle. A burst answers after the earlier bursts
of its AXI ID, so its L is never below the L of such a burst plus its own number of beats.

Not bounded
-----------

The contention bound relies on the fabric rules and on the maxima above being finite. It does not
hold while a root port keeps BREADY or RREADY low or withholds the W beats of an accepted burst,
while the home node takes writes more slowly than the slice presents them (W then grows with the
backlog, which the eight writes above do not cover), or while a fabric keeps i_osnp_ready low
without end. A fabric that answers every snoop just under the timeout makes every snoop faulted in
the sense of k, so L grows by up to F for every step ahead of the request, a multiple of the
timeout, and nothing smaller holds for such a fabric. L is never below T + 2,000, and a request
over L is a fault of the design.

Errors
======

.. list-table:: Faults
   :header-rows: 1
   :widths: 30 18 32 20

   * - Fault
     - Device response
     - Memory
     - Record
   * - burst that AXI4 forbids
     - SLVERR
     - untouched
     - ILLEGAL
   * - burst crosses 4 KB
     - SLVERR
     - untouched
     - CROSS_4K
   * - no window, or a blocked window
     - DECERR
     - untouched
     - DECODE
   * - FIXED or exclusive to a coherent window
     - SLVERR
     - untouched
     - FIXED_EXCL
   * - WLAST misplaced
     - SLVERR
     - no device byte written, a held CPU line written back
     - WLAST
   * - poisoned write, forward policy
     - SLVERR
     - written, every written byte marked poisoned
     - WPOISON
   * - poisoned write, fatal policy
     - SLVERR
     - untouched
     - WPOISON, fatal
   * - CLEAN on SRI or SI
     - SLVERR for that line
     - line not written
     - CLEAN_INV
   * - snoop timeout
     - SLVERR for that line
     - line not written, a late MODIFIED line is refreshed
     - TIMEOUT
   * - stray or duplicate response or data beat
     - the request completes as its first answer decided
     - untouched
     - STRAY
   * - reserved response code
     - none
     - untouched
     - ILLEGAL
   * - memory SLVERR or DECERR on a read or write-back
     - the same code for that line
     - as the home node did
     - MEM_SLVERR or MEM_DECERR
   * - memory SLVERR or DECERR on a refresh
     - none
     - as the home node did
     - REFRESH
   * - poisoned read data, forward policy
     - OKAY with RUSER set on the beats of poisoned bytes
     - untouched
     - RPOISON
   * - poisoned read data, fatal policy
     - SLVERR for that line
     - untouched
     - RPOISON, fatal

A failed line makes its burst's response an error, and the other lines of the burst are still
performed. Every fault logs one record with the code shown. Port faults carry the AXI ID and the
burst's start address. Slice faults carry ID 0 and the line address, except STRAY and ILLEGAL, whose
tag names no line and which carry address 0. A read line logs RPOISON when the data it returns has a
poisoned byte, and only then does the fatal policy fail it. Poison in bytes that the read does not
return is neither reported nor an error. A fetch whose data is not returned, because it is discarded for a MODIFIED answer or
because the line is fetched again, may log RPOISON as well but need not, because no device consumed
its poison. The fatal flag is set only by poison under the fatal policy, and such a record sets
the fatal interrupt status. Every other record sets the non-fatal status. When a memory read returns
SLVERR or DECERR, its data and poison marks are not used. The record layout, the code values and the
interrupt registers are given in the register map.

Error events wait in small queues at their sources, which stall when full, so no event is lost
before the record queue. Stray and reserved-code answers cannot be stalled, so the snoop unit counts
them and records them one at a time after its other events. A fabric that leaves 65,535 or more of
either kind waiting in one slice is outside this specification. The record queue never holds its
sources back. The error unit takes one event per cycle, round-robin over the four ports and the
four slices, each behind a two-entry buffer, and an event that finds 32 records queued is counted
in ERR_LOG_OVERFLOW instead. Every port and every slice is therefore served at least once in 8
cycles, whether or not software pops the queue. A slice passes the events of its tracker, snoop
and memory units through one register, round-robin, so each of these units gives up an event at
least once in 24 cycles. An event at the
head of its unit's queue is recorded, or counted as lost, no more than 24 cycles later at a port
and 48 cycles later in a slice, and every event ahead of it in the same queue adds 8 cycles at a
port and 24 cycles in a slice. A snoop result that logs a record (TIMEOUT or CLEAN_INV) reaches its
request only once the snoop unit's queue of four events has room for its record, so it waits no
more than 48 cycles for that room, and 24 cycles more for every such result ahead of it.

The time within which every request completes is given in Requests that meet (Completion bound).

Performance
===========

The block is required to meet these figures:

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Case
     - Figure
   * - four ports writing strictly ordered 256-byte bursts to distinct lines that miss everywhere
     - at least 0.76 lines per cycle on every port over 20,000 cycles
   * - four ports reading 256-byte bursts of distinct coherent lines that miss everywhere, with
       eight AXI IDs and RREADY high, snoops answered MISS 40 cycles after their handshake, memory
       R 160 cycles after its AR handshake and no memory stall
     - at least 0.76 lines returned per cycle on every port
   * - idle coherent read miss, speculation on, snoop answered within 40 cycles, memory R 160
       cycles after its AR handshake
     - first R beat within 176 cycles of the AR handshake
   * - inbound snoop, outbound snoops answered within 40 cycles, memory writes accepted without
       backpressure, no fault injected
     - answered within 64 cycles of its handshake, extended by the allowances below

Each allowance below extends the 64 cycles of the inbound answer, and they add up.

.. list-table:: Allowances of the inbound answer
   :header-rows: 1
   :widths: 45 55

   * - Condition between the inbound handshake and the answer
     - Allowance
   * - the line's active request is in quarantine at any time
     - the answer comes within 64 cycles after the quarantine ends (see Snoop timeout and
       quarantine)
   * - the slice's memory AW or W channel has valid high and ready low
     - one cycle for every such cycle
   * - the slice's outbound snoop channel has valid high and i_osnp_ready low
     - one cycle for every such cycle
   * - an outbound snoop of the same line is answered later than 40 cycles after its handshake
     - one cycle for every cycle beyond 40 of that snoop's answer, for every such snoop whose
       round trip overlaps the wait

Reset
=====

The block has one reset domain. i_rst_n is sampled on the rising edge of i_clk, and a reset of one
cycle is enough. From the first edge at which i_rst_n is sampled low, and for as long as it stays
low, every valid and ready output is low: AWREADY, WREADY, BVALID, ARREADY and RVALID of every
port, the outbound snoop valid, inbound snoop ready and inbound response valid of every slice, the
valids and readies of every memory master, and PREADY. Both interrupt outputs are low as well. No
interface accepts a transfer in reset.

Reset abandons every outstanding transaction. The root ports, the fabric and the home node must be
reset with the block, and a reset of the block alone is not supported. Reset returns every
register to its reset value, clears the counters and the error log, and empties every table. The
first cycle with i_rst_n high is an ordinary cycle: every interface may present a transfer in it,
and the block handles it as in any later cycle, except that o_isnp_ready and o_m_rready rise only in
the next cycle.

Drain and window changes
========================

Window registers can be written only while the block is drained, through the handshake of
CTRL.DRAIN_REQ and STATUS.DRAINED described in the register map. While DRAIN_REQ is set, W beats of
bursts already accepted are still taken and inbound snoops are still answered. A slice with a
request in quarantine is not idle, so a drain can wait for a quarantine to end.

.. include:: registers.rst
