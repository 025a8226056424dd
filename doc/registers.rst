Register map
============

The registers are reached through an APB4 slave with a 12-bit byte address and 32-bit data. Every
register is one aligned 32-bit word. The block ignores PADDR bits 1:0 and PPROT. PSTRB is honoured
for every writable register: a byte lane whose strobe is low keeps its old contents, and a
write-one field in that lane sees zero.

Every transfer takes three cycles. PREADY is low in the first cycle of the access phase and high
in the second, so each transfer has exactly one wait state. PRDATA and PSLVERR are valid in the
cycle in which PREADY is high, and the effect of a write is visible to a transfer that starts in
the next cycle.

An access to an address that holds no register completes with PSLVERR. Such a read returns zero
and such a write has no effect. Reserved bits of a register read as zero and ignore writes. A
write to a read-only register is ignored and completes without PSLVERR. Write-only registers read
as zero.

Access types used below:

===========  ==============================================================
Access       Meaning
===========  ==============================================================
RO           read only
RW           read and write
W1C          reads the state, writing 1 clears it
WO           write only, a write of 1 starts the action, reads return zero
===========  ==============================================================

Summary
-------

===============  ======================  ======  ============  ==========================================
Offset           Name                    Access  Reset         Description
===============  ======================  ======  ============  ==========================================
0x000            ID                      RO      0x0042484D    block identification
0x004            VERSION                 RO      0x00010000    register map version
0x008            HWCFG                   RO      0x20100404    build parameters
0x010            CTRL                    RW      0x00000001    global control
0x014            STATUS                  RO      see below     drain and idle status
0x018            TIMEOUT                 RW      0x00000200    snoop timeout
0x01C            ORD_MODE                RW      0x00000000    per-port ordering mode
0x020            CNT_CTRL                WO      0x00000000    counter clear
0x040            ERR_FIRST_INFO          W1C     0x00000000    first error, attributes
0x044            ERR_FIRST_ADDR_LO       RO      0x00000000    first error, address bits 31:0
0x048            ERR_FIRST_ADDR_HI       RO      0x00000000    first error, address bits 47:32
0x050            ERR_LOG_INFO            RO      0x00000000    record queue head, attributes
0x054            ERR_LOG_ADDR_LO         RO      0x00000000    record queue head, address bits 31:0
0x058            ERR_LOG_ADDR_HI         RO      0x00000000    record queue head, address bits 47:32
0x05C            ERR_LOG_POP             WO      0x00000000    record queue pop
0x060            ERR_LOG_OVERFLOW        RO      0x00000000    records lost to a full queue
0x070            IRQ_STATUS              W1C     0x00000000    interrupt status
0x074            IRQ_ENABLE              RW      0x00000000    interrupt enable
0x100 + 32n      WIN_BASE_LO(n)          RW      0x00000000    window n base page, bits 31:0
0x104 + 32n      WIN_BASE_HI(n)          RW      0x00000000    window n base page, bits 35:32
0x108 + 32n      WIN_LIMIT_LO(n)         RW      0x00000000    window n limit page, bits 31:0
0x10C + 32n      WIN_LIMIT_HI(n)         RW      0x00000000    window n limit page, bits 35:32
0x110 + 32n      WIN_CTRL(n)             RW      0x00000000    window n type, NS and enable
0x400 to 0x56C   counters                RO      0x00000000    48-bit performance counters
===============  ======================  ======  ============  ==========================================

The window registers exist for n = 0 to 15. Offsets 0x114, 0x118 and 0x11C of each 32-byte window
block hold no register.

Identification
--------------

.. table:: ID (0x000), VERSION (0x004), HWCFG (0x008)

   ========  =====  ======  ==========  ==========================================
   Register  Bits   Name    Reset       Description
   ========  =====  ======  ==========  ==========================================
   ID        31:0   ID      0x0042484D  the characters "BHM"
   VERSION   31:16  MAJOR   0x0001      incremented on an incompatible map change
   VERSION   15:0   MINOR   0x0000      incremented when registers are added
   HWCFG     7:0    PORTS   4           number of root ports
   HWCFG     15:8   SLICES  4           number of slices
   HWCFG     23:16  WINS    16          number of address windows
   HWCFG     31:24  ERRQ    32          depth of the error record queue
   ========  =====  ======  ==========  ==========================================

Global control and drain
------------------------

.. table:: CTRL (0x010)

   =====  ============  ======  =====  ===============================================
   Bits   Name          Access  Reset  Description
   =====  ============  ======  =====  ===============================================
   0      SPEC_EN       RW      1      issue the speculative memory read with each SR
   1      POISON_FATAL  RW      0      0 forwards poison, 1 escalates poison to fatal
   2      DRAIN_REQ     RW      0      request the drained state
   31:3   reserved      RO      0
   =====  ============  ======  =====  ===============================================

SPEC_EN and POISON_FATAL may be written at any time. A request samples them when its port
accepts it (AW or AR handshake), so a change applies to requests accepted in or after the cycle in
which the write completes (PREADY high) and never to those accepted earlier.

.. table:: STATUS (0x014)

   =====  ==========  ======  ===============================================================
   Bits   Name        Access  Description
   =====  ==========  ======  ===============================================================
   0      DRAINED     RO      set once every port and every slice is idle while DRAIN_REQ is
                              set, then held until DRAIN_REQ is cleared whatever SLICE_IDLE
                              shows
   7:1    reserved    RO
   11:8   PORT_IDLE   RO      bit p: port p has no burst outstanding in either direction
   15:12  SLICE_IDLE  RO      bit s: slice s has no tracker, queue entry or memory access
                              outstanding
   31:16  reserved    RO
   =====  ==========  ======  ===============================================================

STATUS is not a stored register, so it has no reset value. Out of reset DRAINED reads 0, and
PORT_IDLE and SLICE_IDLE read all ones once the units have left reset with no traffic.

To change the windows, software sets DRAIN_REQ and polls STATUS until DRAINED reads 1. A port
can still accept an AW or AR in the cycle in which that write completes and accepts none from the
next cycle on, and the bursts already accepted run to completion. A burst accepted in that cycle
shows in PORT_IDLE two cycles later, so the idle bits count toward DRAINED only from the third
cycle of DRAIN_REQ on. Software writes the window registers, then clears DRAIN_REQ, after which
the ports accept requests again and look them up in the new table. DRAINED is updated one cycle
after the idle state it reports.

Snoop timeout
-------------

.. table:: TIMEOUT (0x018)

   =====  ========  ======  =====  ===========================================================
   Bits   Name      Access  Reset  Description
   =====  ========  ======  =====  ===========================================================
   9:0    CYCLES    RW      512    cycles from the snoop handshake to a timeout, 64 to 512
   31:10  reserved  RO      0
   =====  ========  ======  =====  ===========================================================

A write of a value below 64 or above 512 completes with PSLVERR and leaves the register
unchanged. The check is made on the value the register would hold after the write, bytes with a
low strobe included. A request samples CYCLES when its port accepts it, with the timing given for
CTRL.

Ordering mode
-------------

.. table:: ORD_MODE (0x01C)

   =====  ========  ======  =====  =========================================
   Bits   Name      Access  Reset  Description
   =====  ========  ======  =====  =========================================
   1:0    PORT0     RW      0      ordering mode of port 0
   3:2    PORT1     RW      0      ordering mode of port 1
   5:4    PORT2     RW      0      ordering mode of port 2
   7:6    PORT3     RW      0      ordering mode of port 3
   31:8   reserved  RO      0
   =====  ========  ======  =====  =========================================

.. table:: Ordering mode encoding

   =====  ==========  ===================================================
   Value  Name        Meaning
   =====  ==========  ===================================================
   0      STRICT      every write and read of the port is ordered
   1      RO          relaxed ordering of writes is honoured
   2      RO_IDO      relaxed and ID-based ordering are honoured
   3      reserved    refused
   =====  ==========  ===================================================

A write that would leave any field at 3 completes with PSLVERR and leaves the whole register
unchanged. A request samples the mode of its port when the port accepts it, with the timing given
for CTRL.

Address windows
---------------

Each of the 16 windows covers the 4 KB pages from its base page to its limit page, both
inclusive, where a page number is bits 47:12 of a byte address. A page number has 36 bits and is
split over a LO register (bits 31:0) and a HI register (bits 35:32). A request uses the enabled
window with the lowest index that contains its address. A window whose base is above its limit
contains no address.

.. table:: WIN_BASE_LO(n), WIN_BASE_HI(n), WIN_LIMIT_LO(n), WIN_LIMIT_HI(n)

   ==============  =====  ========  =====  =================================
   Register        Bits   Name      Reset  Description
   ==============  =====  ========  =====  =================================
   WIN_BASE_LO     31:0   BASE      0      base page number, bits 31:0
   WIN_BASE_HI     3:0    BASE      0      base page number, bits 35:32
   WIN_BASE_HI     31:4   reserved  0
   WIN_LIMIT_LO    31:0   LIMIT     0      limit page number, bits 31:0
   WIN_LIMIT_HI    3:0    LIMIT     0      limit page number, bits 35:32
   WIN_LIMIT_HI    31:4   reserved  0
   ==============  =====  ========  =====  =================================

.. table:: WIN_CTRL(n)

   =====  =========  ======  =====  ==========================================================
   Bits   Name       Access  Reset  Description
   =====  =========  ======  =====  ==========================================================
   0      ENABLE     RW      0      the window takes part in the lookup
   2:1    TYPE       RW      0      0 coherent, 1 non-snooped, 2 blocked, 3 reserved
   3      NS         RW      0      a coherent access with the no-snoop attribute skips its
                                    snoop
   31:4   reserved   RO      0
   =====  =========  ======  =====  ==========================================================

Every window register can be read at any time. A write to a window register is accepted only
while STATUS.DRAINED is 1. Outside the drained state the write completes with PSLVERR and the
register keeps its value. A write to WIN_CTRL that would set TYPE to 3 completes with PSLVERR and
leaves the register unchanged.

Error capture
-------------

Every error event accepted by the error unit, fatal or not, is offered to three places in the
same cycle: the first-error registers, the record queue and the interrupt status. The events of
the ports and slices are taken one per cycle, round-robin among the sources.

The attributes of an error share one layout in ERR_FIRST_INFO and ERR_LOG_INFO.

.. table:: ERR_FIRST_INFO (0x040) and ERR_LOG_INFO (0x050)

   =====  ========  ==================================================================
   Bits   Name      Description
   =====  ========  ==================================================================
   3:0    CODE      error code, see the table below
   4      FATAL     the event escalated poison under the fatal policy
   5      SRC       0 a root port, 1 a slice
   7:6    UNIT      index of the port or slice
   15:8   ID        AXI ID of the request for a port event, zero for a slice event
   30:16  reserved
   31     VALID     the registers hold an error
   =====  ========  ==================================================================

ERR_FIRST_ADDR_LO and ERR_FIRST_ADDR_HI, and ERR_LOG_ADDR_LO and ERR_LOG_ADDR_HI, hold the byte
address of the request in bits 31:0 and bits 47:32 (bits 15:0 of the HI register). A slice
reports the address of the 64-byte line. While VALID is 0 every field of the group reads zero.

.. table:: Error codes

   ====  ============  ==============================================================
   Code  Name          Event
   ====  ============  ==============================================================
   1     CROSS_4K      burst crosses a 4 KB boundary
   2     FIXED_EXCL    FIXED burst or exclusive access to a coherent window
   3     WLAST         WLAST not on the beat where AWLEN puts it
   4     DECODE        no window, or a blocked window
   5     WPOISON       poisoned write data
   6     CLEAN_INV     CLEAN answer to an SRI or SI
   7     TIMEOUT       snoop timeout
   8     STRAY         stray or duplicate response or data beat
   9     MEM_SLVERR    SLVERR from memory on a write-back or read
   10    MEM_DECERR    DECERR from memory on a write-back or read
   11    RPOISON       poisoned read data
   12    REFRESH       error response to a refresh write
   13    ILLEGAL       illegal response combination
   ====  ============  ==============================================================

First error
~~~~~~~~~~~

The first-error registers capture the first event accepted while ERR_FIRST_INFO.VALID is 0 and
then hold it. Writing 1 to ERR_FIRST_INFO.VALID clears the capture, and the next event accepted
after the write is captured. An event accepted in the cycle of the clear is not captured.

Record queue
~~~~~~~~~~~~

The record queue holds up to 32 events in the order they were accepted. ERR_LOG_INFO,
ERR_LOG_ADDR_LO and ERR_LOG_ADDR_HI show the oldest record, and VALID is 1 while the queue holds
a record. Writing 1 to ERR_LOG_POP.POP (bit 0) removes the oldest record. A pop of an empty queue
has no effect. Software reads the three head registers and then pops.

An event that arrives while the queue holds 32 records is not recorded, and ERR_LOG_OVERFLOW
counts it. The overflow count is 16 bits wide (bits 15:0), stops at 65,535 and is cleared only by
reset. A lost record still updates the first-error registers, the interrupt status and the error
counters.

Interrupts
----------

.. table:: IRQ_STATUS (0x070) and IRQ_ENABLE (0x074)

   =====  ========  ======================================================
   Bits   Name      Description
   =====  ========  ======================================================
   0      NONFATAL  an event with FATAL = 0 has been accepted
   1      FATAL     an event with FATAL = 1 has been accepted
   31:2   reserved
   =====  ========  ======================================================

A status bit is set by every accepted event of its kind, whether or not it is enabled, and stays
set until software writes 1 to it. When an event sets a bit in the same cycle as the clear takes
effect, the bit stays set. The non-fatal interrupt output is IRQ_STATUS.NONFATAL AND
IRQ_ENABLE.NONFATAL, and the fatal output is the same for bit 1. Both outputs are registered and
level sensitive.

Performance counters
--------------------

Every counter is 48 bits wide and counts from zero after reset, wrapping at 2^48. Counter k sits
at offset 0x400 + 8k. Its LO register (0x400 + 8k) holds bits 31:0 and its HI register
(0x404 + 8k) holds bits 47:32 in bits 15:0.

A read of a LO register loads bits 47:32 of the same counter, as they were at that read, into a
holding register. A read of the HI register of that counter returns the holding register, so
reading LO and then HI of one counter gives one consistent 48-bit value. A HI read that does not
follow a LO read of the same counter returns the current bits 47:32, which are not consistent
with an earlier LO read. Any LO read reloads the holding register.

A counter read includes every event of cycle A − 5 or earlier and no event of cycle A − 2 or
later, where A is the first access cycle of the read.

Writing 1 to CNT_CTRL.CLEAR (bit 0) sets every counter to zero. Events that occur within two
cycles of the clear may be counted or lost.

The slice counters count the events of all four slices together. An event of several slices in
one cycle adds the number of slices.

.. table:: Counters

   =====  ===============  ===========  ========================================================
   k      Offset (LO)      Name         Counts
   =====  ===============  ===========  ========================================================
   4p     0x400 + 32p      P_RD_LINES   lines read by port p (p = 0 to 3), one per line sent to a
                                        slice
   4p+1   0x408 + 32p      P_WR_LINES   write lines of port p sent to a slice, those of aborted
                                        bursts included
   4p+2   0x410 + 32p      P_RD_BURSTS  read bursts accepted by port p
   4p+3   0x418 + 32p      P_WR_BURSTS  write bursts accepted by port p
   16     0x480            SNP_SR       SR snoops issued
   17     0x488            SNP_SRI      SRI snoops issued
   18     0x490            SNP_SI       SI snoops issued
   19     0x498            RSP_MISS     MISS responses taken as a snoop's answer
   20     0x4A0            RSP_CLEAN    CLEAN responses taken as a snoop's answer
   21     0x4A8            RSP_MOD      MODIFIED responses taken as a snoop's answer
   22     0x4B0            INSNP        inbound snoops accepted
   23     0x4B8            RELEASE      releases of owned lines granted
   24     0x4C0            STALL        inbound snoops not answered at once
   25     0x4C8            REFETCH      reads fetched again, counted at their pull
   26     0x4D0            REPLAY       requests replayed into snoop or memory issue
   27     0x4D8            TIMEOUT      snoop timeouts
   32+c   0x500 + 8c       ERR_CODE(c)  error events with code c (c = 1 to 13)
   =====  ===============  ===========  ========================================================

A snoop's answer is the first response taken for it while it is live, a late one in its quarantine
included. Stray, duplicate and reserved-code responses are not counted.

Counter indices 28 to 32 are not used, so offsets 0x4E0 to 0x507 hold no register.
The error counters count every accepted error event, including those lost to a full record
queue.
