===============================
Bensheim-IOCU microarchitecture
===============================

The block is built from four root-port groups, one crossbar and four slices, with an error unit
and a register unit beside them. A root-port group holds the AXI slave (bhm_port with its window
lookup bhm_win), the port's ordering unit (bhm_ord) and its read return unit (bhm_dat). A slice
(bhm_slice) holds the tracker (bhm_trk), the owned-line buffers (bhm_own), the snoop unit
(bhm_snp) and the memory master (bhm_mem). bhm_top instantiates them. Types, channel structs and
parameters are in bhm_pkg. The common parts are a FIFO (bhm_fifo), a round-robin arbiter
(bhm_rr_arb) and a one-read one-write RAM wrapper (bhm_ram_1r1w) with a registered read.

Every unit registers its outputs, so no path crosses a unit boundary unregistered. The one exception
is the gating of valid and ready outputs with i_rst_n, which keeps them low for the whole reset. A
pipeline stage is designed to hold at most one 32-bit add or one 40-bit compare with its reduction,
so that it fits the 1.74 ns cycle at 575 MHz on ASAP7. Arrays above 4,096 bits sit behind
bhm_ram_1r1w.

Units
=====

.. list-table::
   :header-rows: 1
   :widths: 18 8 74

   * - Unit
     - Count
     - Job
   * - bhm_port
     - 4
     - AXI4 slave. Checks each burst, gathers W beats into lines, sends lines to the slices under
       credits, returns B and R in per-ID order and splits lines back into R beats.
   * - bhm_win
     - 8
     - Window lookup and the page part of the slice hash, one for the AW side and one for the AR
       side of each port.
   * - bhm_ord
     - 4
     - Ownership and commit state of the port's 256 write sequence numbers, commit head, RO and IDO
       rules, burst validation, release test-and-clear, read ordering heads.
   * - bhm_dat
     - 4
     - The port's 256-line read table, per-ID lists, ordering point checks, pulls from the slices,
       return buffer.
   * - bhm_xbar
     - 1
     - Per (slice, port) request queues with credits, slice-to-port response routes, port-to-slice
       pull route, and the fixed-latency sideband between the slices and the ordering units.
   * - bhm_trk
     - 4
     - Tracker table (128 read and 64 write), two-stage same-line CAM with a request and an
       inbound-snoop search port, allocation with reservations and caps, waiter sets and election,
       replay into snoop and memory issue.
   * - bhm_own
     - 4
     - Read, write and refresh line buffers, byte-mask merge, poison marks, ownership substate of
       write trackers, inbound snoop queue and the stall-or-release decision.
   * - bhm_snp
     - 4
     - Outbound snoop issue, tag generations, combined response and data decode, stray and
       illegal answer detection, timeout and quarantine.
   * - bhm_mem
     - 4
     - AXI4 master toward the home node. Line reads, write-backs and refreshes, urgent writes
       first, in-order write completions, memory error records.
   * - bhm_err
     - 1
     - Error event intake from the ports and slices, first-error capture, record queue, interrupt
       status.
   * - bhm_csr
     - 1
     - APB4 registers, modes and windows, drain handshake, 48-bit counters.

Channels between units
======================

The meaning of every field is fixed by the structs in bhm_pkg. Channels marked valid-only have no
ready, and the receiver takes them in the cycle they are valid.

.. list-table::
   :header-rows: 1
   :widths: 18 20 14 48

   * - Channel
     - From, to
     - Handshake
     - Contents
   * - cfg
     - bhm_csr, every unit
     - level
     - modes, timeout, drain request, window table
   * - ord_alloc
     - bhm_port, bhm_ord
     - valid-only
     - a good write burst: first sequence number, line count, mode, RO, IDO, class, snoop
   * - ord_bval
     - bhm_port, bhm_ord
     - valid-only
     - the burst's beats are in, with ok when WLAST was correct
   * - ord_heads
     - bhm_ord, bhm_port and bhm_dat
     - level
     - oldest uncounted write of the port and of each requester class
   * - wline, rline
     - bhm_port, bhm_xbar
     - credits
     - one gathered write line or one read line, with sequence number or read index and the
       modes of the request. A read line carries the first and last byte of the line that it
       returns
   * - wq, rq
     - bhm_xbar, bhm_trk
     - pop
     - heads of the (slice, port) write and read queues
   * - rd_alloc
     - bhm_port, bhm_dat
     - valid/ready
     - one read table entry per line, with ID, burst tag, ordering point and class. An index
       offered with ready stays offered until it is taken
   * - rd_deliver
     - bhm_dat, bhm_port
     - valid/ready
     - a line in per-ID order with its code, data and poison
   * - place
     - bhm_trk, bhm_xbar, bhm_dat
     - valid/ready, then valid-only
     - the (slice, tracker) of a read line, reported once when the line takes its tracker
   * - pull, pdata
     - bhm_dat and the slice through bhm_xbar
     - valid/ready
     - a request for a placed line, held in the slice until the line's result is there, and its
       answer: data with poison, an error code, or refetch
   * - wcpl
     - bhm_own, bhm_xbar, bhm_port
     - valid/ready, then valid-only
     - exactly one completion per write line that reached a slice
   * - evt
     - slice, bhm_ord
     - valid-only, one register
     - OWNED, DONE or FAILED for (port, sequence number)
   * - commit
     - bhm_ord, slice
     - valid-only, one register
     - COMMIT or ABORT for (slice, tracker), at most one per port per cycle
   * - rel, rel_rsp
     - slice, bhm_ord and back
     - valid-only, one register each way
     - release request for an owned write and its grant or refusal
   * - heads
     - bhm_ord, slice
     - level, one register
     - commit head sequence number of every port
   * - snp_req, snp_issued, snp_rsp
     - bhm_trk and bhm_snp
     - valid/ready, valid-only
     - snoop issue with the speculative read flag, the report of its fabric handshake, then
       exactly one result
   * - qend
     - bhm_snp and bhm_trk
     - valid-only
     - quarantine end, its tracker and the late flag
   * - osnp_spec, spec_room
     - bhm_snp and bhm_mem
     - level
     - the speculative read flag of the outbound snoop register, and room for speculative reads
   * - mrd_req, mrd_rsp
     - bhm_trk and bhm_mem
     - valid/ready, valid-only
     - line read by tracker (not speculative) and the data of every read
   * - mwr_req, mwr_hs, mwr_rsp
     - bhm_own and bhm_mem
     - valid/ready, valid-only
     - write-back or refresh, its data handshake (once AW and W have both passed), its B
   * - err
     - ports and slices, bhm_err
     - valid/ready
     - error events, queued at the source, which stalls when its queue is full
   * - perf, idle
     - ports and slices, bhm_csr
     - level
     - one-cycle counter events and idle status

The sideband between the slices and the ordering units has a fixed latency of one register in
each direction. A release answer and a commit leave bhm_ord with the same latency, so a slice sees
a COMMIT no later than the refusal of a release for that write. An owned report passes one more
register at the input of bhm_ord before it counts for a commit, while a release request does not,
so the release round trip is four registers.

Root port
=========

bhm_port splits into an AW side, a W gatherer, a B unit, an AR side and an R unit.

The AW side takes the handshake into a skid register and decides in the next stage. That stage holds
the window lookup result of bhm_win (registered in the handshake cycle), the burst shape, the checks
in their fixed order and the room test of the ordering window. The room test keeps the tail within
256 of both the ordering head and the oldest write line whose completion has not arrived, and within
255 of the ordering point of the oldest read held in the AR side (registered there), so that the
point of a read waiting for read table entries still compares correctly. A good burst sends
ord_alloc and a context to the W gatherer. Every burst, good or failed, takes an entry of the B
unit. AWREADY is a register, low while the skid register is full or a drain is requested, and gated
by i_rst_n. Every valid output of the port is gated by i_rst_n as well, so it is low from the first
cycle of a reset.

The W gatherer takes beats into a two-entry buffer with a registered ready, so W beats can arrive
before their AW. Burst contexts wait in AW order. Each beat is masked by its active lanes and
merged into a line accumulator, the later beat winning on a byte written twice. A line leaves when
its last beat has been merged. A WRAP burst that starts inside a line parks that line in a hold
register until its last beats return to it. Lines wait in a two-entry queue and are sent under
per-slice credits. At the burst's last beat the gatherer sends ord_bval and, for a misplaced
WLAST, the WLAST record.

The B unit keeps 64 burst entries in a ring, allocated and retired in AW order. A chain of
predecessors per ID holds a burst until the previous burst of its ID has answered. A 256-entry
map from sequence number to burst tag counts the line completions. A burst answers once its beats
are in, all its lines have completed and its ID is free. The first non-OKAY code of a line
replaces OKAY. The answering burst is picked by a tree in one stage and answered in the next.

The AR side has the same skid register and decision stage, then walks the lines of the burst at
one per cycle. The ordering point of a read is the write tail once every AW accepted up to the
read's AR handshake has been allocated in bhm_ord. Each line takes a read table entry from bhm_dat
(rd_alloc) and is sent under per-slice credits, through a queue that is bypassed when empty. When no
line is queued or waiting for its entry, the line is sent in its issue cycle with the index that
bhm_dat offers, and the entry is taken in the next cycle. This relies on an offered index staying
offered until it is taken. Every read line carries the first and last byte that its beats
return in the line (its byte span), worked out once per burst and taken whole for the lines between
the first and the last. A WRAP burst that starts inside a line of a larger container sends that
line once, as the first of its lines and with the whole line as its span. Such a burst takes one of
the R unit's two stash entries when its first line issues, and a third such burst waits at issue
until an entry is freed. A failed burst takes one local entry and sends nothing. A non-snooped read
whose ordering point has not passed at issue is sent with its stale flag set. Burst tags come from
a 64-entry free list.

The R unit takes delivered lines into a two-entry buffer and cuts each into its beats (narrow,
unaligned and WRAP included). A line delivered into an empty buffer gives its first beat in the
next cycle. RUSER of a beat is the OR of the poison bits of its active lanes. A
failed burst answers all its beats from its one entry. A burst that comes back to its start line
copies that line, with its poison bits and response, into its stash entry when the first beats
leave it. After the burst's last delivered line, the remaining beats are cut from the stash while
the next delivered line waits, and the last beat frees the entry.

Error events of the AW side, the gatherer and the AR side are merged round-robin into a small
queue, which stalls its sources when full.

Ordering unit
=============

bhm_ord keeps the state of the port's 256 sequence numbers as bit vectors: allocated, owned,
validated, aborted, commit sent and counted. Per entry it also keeps the wait rule (none, class or
all, from the mode and attributes at AW), the class, the snoop flag, and the slice and tracker of
its owner. An allocation and a burst validation each set a range of up to 64 entries in one cycle.

The head engine reads the 16 entries from the head out of the two aligned groups of 16 that hold
them. It passes counted entries and fires the first uncounted one when it is owned, validated or
aborted, and not yet sent. A write that commits
away from the head (RO, IDO at its class head, or an abort) is found by a two-stage pick over 16
groups of 16 entries starting at the head (bhm_ord_pick). One COMMIT or ABORT leaves per cycle, the
head first. A committed snooped write counts at once. A non-snooped write counts when its DONE
arrives, and a failed one when its FAILED arrives.

A failed line can reach the head and be freed before its burst is validated, so a burst validation
sets the validated or aborted bit only of entries that are still allocated. A freed entry is not
allocated again before that validation, because the port reuses a window line only after its burst
has answered.

Arriving OWNED, DONE and FAILED reports are decoded into entry vectors and registered at the unit
input, so a report takes part in the commit decisions of the cycle after it arrives. The owner
(slice and tracker) is written in the cycle of arrival, a cycle before a commit can read it.
Release requests are not registered and are answered in the cycle they arrive. A release counts
its write as owned when the entry is owned, when its report waits in the input register, or when
its report arrives in the same cycle, and is granted when the entry is also not sent and not
committed in that cycle. A grant clears the owned bit and the registered report. The commit of the
cycle is matched against a release by its offset from the head, so the release test does not wait
for the head index addition. The class heads are found by a two-stage search
from the head, first within each group, then over the groups, so they lag the state by two cycles. A
stale head only delays a decision.

Read return
===========

bhm_dat holds the 256-entry read line table of its port. Free indices are handed out one per cycle,
first every index in turn from reset on (index 0 is offered in the first cycle after reset), then
from a FIFO of the indices freed at delivery. Each allocation appends the line to the list of its
AXI ID. The ordering point of every line is compared against the heads a quarter of the table per
cycle, so a line sees a head change within four cycles.

The slices report where each line is placed (slice and tracker) when the line takes its tracker. A
line is pulled when it is at the front of its ID's list, its ordering point has passed, it has been
placed, and a return buffer slot is free. Its data need not have arrived, because the slice holds a
pull until the line's result is there. The pull stage takes the next line of the last pulled burst
first and then a two-stage pick over the table. The return buffer has 192 line slots in a RAM, and
the last free slot is kept for a line that is next to deliver. A pull that waits in its slice holds
its slot. Because a line is pulled soon after placement, a slot is held for a little more than a
memory round trip, and 192 slots carry 0.76 lines per cycle for up to 252 cycles from pull to
dispatch. Each line keeps the index of its slot, and the free slot count is a register, so no slot
search lies on the pull or dispatch path. A slot is released in the cycle after its line leaves,
from registers, so the dispatch decision does not reach the slot decode.

Pulled answers are registered at the unit input, so the slot lookup of an answer starts from a
register. A dispatch stage moves one line per cycle into a two-line output queue in per-ID order,
bypassing the RAM when the answer is next to deliver. An answer carries the line's response code,
and a failed line is delivered like a data line, with zero data. A refetch answer frees the slot,
and the line is pulled again.

Crossbar
========

bhm_xbar holds a write queue and a read queue of four entries for every (slice, port) pair, 32
queues in all. A port holds a credit per queue and sends only with one. The credit returns one
cycle after the slice pops the entry. Write completions, placement reports and pulled data run
from the slices to the ports, and pulls from the ports to the slices. Each of these routes has a
queue for every (source, destination) pair, a round-robin arbiter per destination and an output
register. The queues hold four items, except those of pulled data, which hold two lines
(bhm_xbar_voq). A source may hand over an item only while every one of its queues has room, so its
ready is a register and does not depend on the destination of the item on offer. With one queue per
source, an item for a busy destination would hold back the items behind it, and a full read or
write stream, close to one item per source and cycle, would be served at about two thirds of that
rate. An item that finds its queue empty and its destination free passes in one cycle. The routes are independent, because a
placement report always reaches bhm_dat before the line can be pulled. The sideband runs through
one register in each direction.

Write queues
------------

A write line is split into its header (port, address, sequence number, snoop, poison and timeout)
and its payload (data and strobes, 576 bits). The headers of a queue are held in a four-entry flop
FIFO, whose count and full flag are the queue's. The payloads of the first two lines are held in a
head and a next register per queue, and the payloads behind them in a register file. Every port has
two register files (bhm_ram_1r1w), one shared by slices 0 and 1 and one by slices 2 and 3. A slice
sees the header FIFO's head and the head register, and a line is shown while the head register is
full.

.. list-table::
   :header-rows: 1

   * - Storage
     - Per queue
     - Size
   * - header FIFO
     - 1
     - 4 x 65 flops
   * - head and next registers
     - 1 each
     - 576 flops each
   * - payload register file
     - shared by two queues
     - 8 x 576, four rows per queue

An arriving payload is written to the head or next register when no payload of its queue waits in
the register file and a register is free behind the payloads kept after this cycle's pop. Otherwise
it is written to the queue's next register file row. The rows of a queue form a ring of four,
because a queue whose reads are delayed can hold all its payloads in the register file. A port
sends at most one line per cycle, so a register file takes at most one write per cycle.

A register file has one read per cycle. A queue asks for a read while payloads of it wait in the
register file and at most one of its head and next registers is full after this cycle's pop and
loads. The pop arrives late from the slice and reaches the read address through the arbiter, so the
request is decoded from the registered number of payloads held in head and next or landing from a
read, with the pop applied last. A popped queue always qualifies, because that number never exceeds
two. The read data leaves the register file in the next cycle and is loaded into head or next at the
end of it, behind the payloads still held. A read is therefore issued only when its payload has a
register to land in whether or not the queue is popped in that cycle. A queue left with both
registers empty goes first, and otherwise the two queues alternate. A queue popped every cycle gets
a payload every cycle while the other queue takes no reads, because each pop leaves at most one
register full. When both queues of a register file are drained at once, the next register covers the
cycle in which one of them waits for the read. A port's full backlog of 16 lines is drained within
seven cycles by slices that each pop every other cycle (crossbar unit test xbar_drain).

Layout size
-----------

The parameters PORTS and SLICES set the crossbar's size and default to the block's four ports and
four slices, which the block always uses. At full size the crossbar is far past 40,000 cells
(``make synth-xbar``), the size above which a block is laid out at a reduced size, so it is laid
out at one port and two slices (PORTS 1, SLICES 2). The reduced crossbar keeps a write and a read
queue for every (slice, port) pair, a queue per (source, destination) pair with a round-robin
arbiter per destination on every route, and one register in each direction of the sideband. A
register file is always shared by the queues of two slices, so at two slices a port has one.

The slice select of a port request and the destination of an item on a route are as wide as the
size needs, one bit at two slices or one port. The port and slice fields of the lines, responses
and sideband items keep the package's width, and only values below PORTS or SLICES may be sent.
Elaboration stops for PORTS outside 1 to 4 or SLICES other than 2 or 4. The crossbar unit tests run
at the default size and at the layout size (``xbar_reduced_*``).

Slice
=====

bhm_slice connects bhm_trk, bhm_own, bhm_snp and bhm_mem and merges their error events
round-robin into one source for bhm_err.

Tracker and CAM
---------------

bhm_trk holds 192 trackers per slice. Read trackers take indices 0 to 127 and write trackers 128 to
191. A tracker's line address is its CAM key, and only the line's active tracker holds the line's
token. The unit is built from the request pipeline with admission (bhm_trk_adm, its per-port counts
in bhm_trk_quota), the CAM (bhm_trk_cam), the second search port with the election (bhm_trk_srch,
bhm_trk_elect), the tracker table (bhm_trk_tbl) with its ordering fields and yield checks
(bhm_trk_yield) and its read tracker fields (bhm_trk_tbl_rd), the issue pickers with their output
registers (bhm_trk_iss) and the read ready report with the pull answer (bhm_trk_rdret).

Requests enter through a three-stage pipeline. In stage 0 a round-robin arbiter picks one of the
eight queue heads (four ports, read and write) whose port may take a tracker of that kind. A read
that rejoins its line after a refetch takes stage 0 ahead of new requests. The new request takes
the next free tracker and writes its CAM key in the same cycle. Stage 1 compares the line address
with all 192 keys and registers the match vector. Stage 2 masks the matches with the token holders:
with no holder the request becomes active at once, otherwise it joins the holder's waiter set.
Because the key is written in stage 0, a request one cycle behind on the same line sees it in its
own stage 1, so two back-to-back requests to one line always see each other. Stage 2 masks the
stage-1 matches with the token holders of its own cycle, so a tracker that has left the line since
stage 1 is not taken for its holder. A request takes its tracker in stage 0, so allocation in stage
2 cannot fail.

Allocation is accounted per port. Each port keeps one write tracker and four read trackers of the
slice in reserve, and no port holds more than 24 write trackers or 64 read trackers. A port may take
a tracker when it is below its cap, a tracker is free, and taking it leaves enough free trackers for
the reserves of the other ports. One read and one write tracker return to the pool per cycle. A
read answered directly from its arriving memory data (see the read return part below) returns in
the cycle of its answer, when it holds no token and no inbound snoop waits on it, and no tracker
is returned by the pool pick in that cycle. Its index is offered for allocation in the next cycle
when no other read tracker is free, so a tracker is taken again two cycles after its answer. Every
other tracker returns from its done state through the pool pick, two cycles after it is done, and
a read with a picked answer only once bhm_own has read that answer's line from the read buffer.
Until then no new read of the tracker can write its read buffer entry.
The free count of each kind and, per port, the reserve still owed to the other ports are kept as
registers. Each moves by at most one in a cycle, so the test for the next cycle is one increment
and one compare away from the registers, and the port counts are never summed. The quota works out
that test for every port a tracker could be returned from in the cycle, and the return only selects
the result, so a returned tracker can be taken again in the next cycle.

Every pick of the table (free tracker, snoop and memory read issue, read refresh, the search ports,
rejoin and read answer) reaches the table as a one-hot grant, and the picked entry's fields are
selected with the grant rather than by an index. The free and pool return vectors are registers
loaded from the table's next state, so they are exact rather than a cycle late. The wake vector of
inbound snoops waiting on a tracker is registered from the table registers instead, with the entry
woken in that cycle masked, so a woken snoop looks its line up one cycle later and the table update
stays out of the wake arbiter's path.

The table keeps the line state of every tracker (its state, token, waiter set, election, hold and
inbound wait bits, port, stamp and timeout) and the fields of the write trackers. bhm_trk_tbl_rd
keeps the fields of the read trackers (fetch results, watch and stale marks, ready and rejoin
requests, answer code and read table index). From the table registers and the results and picks of
the cycle it works out the next state of every read and whether the read leaves its line, and the
table applies that ahead of the snoop issue, the election, the handover and the activation of the
same cycle. The table then tells bhm_trk_tbl_rd which reads it activates, and whether each one
fetches from memory without a snoop. Apart from the activation, which bhm_trk_tbl_rd only writes
into its registers, every input that it takes from the table is a register, so no path crosses
between the two more than once. The allocation writes the new tracker after the per-entry update,
which never changes a free tracker, so the allocation path from the request queues ends in the
table and read field registers and does not pass through the per-entry update.

A second search port serves the other lookups of a line, with the same two CAM stages. In order of
priority they are: the marking of fetched reads as stale when a write gains ownership, a repeated
lookup of an inbound snoop woken from a wait, and then elections and yield checks, taken in turns
with new inbound snoop lookups. A yield check is the search of a waiting write that is its port's
commit head, or of a waiting read whose ordering point has passed and that is late, for an owned
holder of its line. The holder found is asked to yield, and bhm_own turns that into a release
request unless the write has committed. A holder that is its port's commit head is not asked by a
read. Each read tracker counts its cycles in the waiter set (bhm_trk_yield), from zero each time it
joins, and is late once it has waited YIELD_LIMIT cycles (256, a constant of bhm_pkg). The slice
sees each port's head a few cycles late, so a write that has only just become its port's commit
head can still be asked to yield by a late read. Each waiting tracker makes one check per change of ownership in the slice, and again
when it becomes commit head or its ordering point passes, so a holder that is still snooping is
looked at again once it owns the line. A write that gains ownership of a line on which reads have
been fetched ahead of their ordering point first marks those reads stale and only then reports
OWNED, so the mark always precedes the commit. When a line gets a new active tracker, by election or by a new request,
while an inbound snoop waits on it, the new tracker holds its snoop back until that inbound snoop
has looked the line up again, so the inbound snoop is answered MISS instead of waiting for the new
snoop.

The election (bhm_trk_elect) reduces the waiter set of a line in a tree of four-way comparisons, one
level per cycle, four levels for 192 trackers. Writes that are their port's commit head and late
reads rank first, then the older 16-bit arrival stamp wins. A read that is fetched again and a write
that was released keep their stamp, so a released or yielded write is elected again by its age as
soon as its line has no active tracker. A write that yielded stands for election again on its line,
and as a write that is not its port's commit head it ranks behind the late read or commit head that
caused the yield. The leaving tracker keeps the line's token until the result is applied, so requests that
arrive meanwhile join its waiter set, and the election runs again when its winner can no longer
take the line and a request has joined. Round-robin pickers then hand the
active trackers to snoop issue, memory read issue, refresh issue and pull answers.

A write holds its line from the MISS or MODIFIED that makes it owner, and the table keeps a hold
bit per tracker for it. An inbound snoop whose lookup finds the line's
token holder clears that holder's bit, so a hold never outlives an inbound snoop to its line. When
the election result is applied on a line whose leaving tracker is a freed write with its hold bit
set, and the winner is a write that snoops, the winner owns the line at once: it goes to the
ownership marking or straight to OWN without a snoop, sets its own hold bit, and counts as gaining
ownership for the reads of the line. The handover is refused while an inbound snoop to the line is
in bhm_own_isnp, in any state from queued to answered and not sent, while one waits on the leaving
tracker, or while one looks the line up in the cycle of the result. For the first, bhm_own_isnp
exports a registered busy bit and the line address of each of its 16 entries, and the election
compares them with its line in the cycle before its result. A snoop accepted later looks the line
up only after the result has been applied, and finds the new owner. A failed write, a write in
quarantine and a non-snooped write never set the bit, and every tracker that issues a snoop clears
it.

A write that yields keeps its bit, and a commit head elected in its place takes the line by
handover. A read whose ordering point has passed and that is elected on a held line, after a yield
or after a freed write, takes the hold, issues its memory read without SR, as a non-snooped read
does, and leaves the line once the memory read is issued. The next write elected then takes the
line by handover from the read, so a yield to such a read costs no snoop and cannot meet a snoop
timeout of the read. The yielding write leaves its line only after the data handshake of the
refresh of a held CPU line, so the read's memory read sees that line. A read whose ordering point
has not passed issues SR, which ends the hold, so on a held line the election ranks such reads
below every other waiter. The exclusions of the handover apply to the reads as well.

bhm_own frees or requeues a write only after the answer of an inbound snoop attached to it has been
sent, so a released write joins the election only once its RELEASED has gone out, and no line
elects a successor while such an answer waits. A MISS is sent in the cycle after its lookup and
always ahead of a later snoop of the line.

A request that becomes active in an idle slice goes from stage 2 straight into the snoop output
register. A read tracker issues SR. When speculation is on the SR carries a flag, and bhm_mem
issues the memory read itself at the snoop's fabric handshake, so the issue report of the snoop
unit only marks the read outstanding. Otherwise the memory read is issued after MISS or CLEAN. A
non-snooped read issues the memory read at once. A read whose memory read is still outstanding
when it is answered or fails waits in a drain state until the data returns, so its ARID is never
reused early.

The read return part (bhm_trk_rdret) reports each read tracker's placement once after allocation
and takes one pull per cycle. A pull marks its tracker, and the read is answered once its result is
there, in one step with its watch: data, refetch when the read is stale, or an error code (SLVERR
for poison under the fatal policy and for timeouts, the memory code for memory errors). A pull that
waits when the memory data of its read arrives is answered from that data in the same cycle (a
direct answer), unless the read is stale or failed. The other answers are picked round-robin one
cycle ahead of their issue, which keeps the 128-way pick off the path back into the tracker
fields. The picked read is masked from the next pick, and its answer is worked out again from the
tracker fields in the issue cycle, so a stale mark or an early refetch in between is seen. A direct
answer goes ahead of a picked one in the same cycle. At most one answer is issued per cycle. A
direct answer needs no read buffer access, so its tracker can return to the pool in the cycle of
the answer. A picked answer reads the buffer later from the command queue in bhm_own, which
reports each such read to the tracker table in the next cycle, and the tracker returns from the
done state after that report. A pick that stands behind a full error queue is dropped, so the
reads picked after it are not held.

Answers are sent under eight credits, one per answer place in bhm_own. A credit returns in the
cycle after its answer's handshake on the crossbar and can be used in the cycle after that, six
cycles after its answer was issued, so eight credits carry one answer per cycle with two cycles
of output stall to spare. A stale read is answered refetch even when its data is poisoned
under the fatal policy, because that data is never returned and bhm_dat pulls the read again. A
read that timed out leaves its line at the end of its quarantine whether or not its SLVERR has been
pulled, because the pull may wait for a write that needs the line.

A stale read whose ordering point has passed is fetched again without waiting for its pull, once it
holds its data and before its answer is sent. Its watch is cleared, and it rejoins its line at
once, or after the drain state when the memory read of its first fetch is still outstanding. This
matters behind a strict port whose head was held by a quarantine, because the port's stale reads
then refetch side by side, where at their pulls they would refetch one after another in the order
of their IDs. A per-tracker flag records that the pull is still owed a refetch answer, so a pull
that finds the read fetched again is answered refetch once the second fetch holds its data, and
bhm_dat pulls the read again for that data. A pull in the cycle of the decision takes the ordinary
stale branch instead. The owed answer costs one pull round trip after the second fetch, which the
refetch at the pull hides. The refetch at a pull and the early refetch share one step, which
clears the watch and the stale mark. The watch is never set again, so a read is fetched again at most once.
A read whose response is an error is not refetched early, and the answer pick gives a failed read
its error code even when it is stale, so a failed read is never fetched again.

Poison counts only in the bytes that a read returns. The read return part keeps each read
tracker's byte span from its allocation, and when memory or MODIFIED snoop data arrives it reduces
the data's poison marks under the span to the one poisoned bit of the table. That bit decides the
SLVERR under the fatal policy and the RPOISON record, which is logged when the read is answered
with its data or with that SLVERR. The line's own marks travel on with the data, and the port sets
RUSER from the active lanes of each beat. A line that has any poison mark is answered by the picker
and never directly, which keeps the span lookup out of the direct answer. A read whose answer logs an
RPOISON record takes part in the pick only while the read error queue has room, so other answers
pass it while the queue is full and the queue's full test stays off the answer grant.

A read leaves its line when its snoop is answered MISS or CLEAN, and its memory read completes
under the watch while the waiters of the line are elected. After MODIFIED the read stays the
active tracker until the data handshake of its refresh. A non-snooped read leaves its line when its
memory read is issued. A read that leaves the line in a quarantine does so at the quarantine's end.

Each read tracker keeps its ordering point, the write sequence number of its port at the AR
handshake. A registered compare with the port's commit head, as broadcast to the slice, marks the
reads whose ordering point has passed. A bridge write that gains the line marks stale only the
fetched reads whose ordering point may still be ahead, because a read whose ordering point had
passed holds the value of the line at an instant after that point. The head reaches the slice a
few cycles late, which can only keep a read counted as ahead for longer and cause a refetch that
was not needed. A read with IDO set is compared with the port's head rather than with the head of
its requester class, which errs in the same direction. An inbound INVALIDATE marks every fetched
read of the line.

Owned lines
-----------

bhm_own keeps the ownership substate of the write trackers (owned, release pending, released with a
write-back, committed, aborted, failed, finished) and the line buffers (bhm_own_buf). The read
buffer (128 lines), the write buffer (64 lines of device bytes and strobes) and the refresh buffer
(64 CPU lines with poison) are RAM wrappers of 576 bits per line.

The read buffer is built as two banks of 128 lines, one written only by snoop data and one only by
kept memory data. Neither the snoop data channel nor the memory R channel can be stalled, and each
can bring a line for a read tracker in every cycle, so each has a write port of its own and nothing
waits between the channel and the buffer. Memory data waits one cycle for the decision whether to
keep it, and a MODIFIED or late MODIFIED line of the same tracker in that cycle drops it, so snoop
data always wins over memory data of its tracker. A flag per read tracker records which bank took
the later write. Both banks are read together, and the flag, looked up at both candidate read
addresses and sampled with the read, selects the line. This keeps the lookup out of the read enable
and the late pick between a refresh write and a pull answer down to a two-way select. A write in the cycle of a read of the same entry
leaves both the flag and the line read at their old values.

At commit the write-back is built from the write and refresh buffers: the device line alone for a
full line, the merged line for a partial line with a CPU line held, and the strobed device bytes
otherwise. A granted release, an abort or a late MODIFIED writes the held CPU line as a refresh.
Writes wait for memory issue in two round-robin pickers, the urgent one (an inbound snoop waits on
the write) ahead of the normal one, alternated with the refresh writes of read trackers. The picked command is
registered before it addresses the buffers, to keep the 64-way pick out of the buffer address. The
commits from bhm_ord are registered at the unit input. When no write-back waits and the command
register is empty, the write-back of a registered COMMIT reads the write buffer in that cycle,
picked among the four ports alone, so the input register costs no cycle. A direct write-back never
reads the read buffer, so the read buffer address is taken from the command register alone.
Memory writes have two output slots.

Pull answers other than direct ones wait in a command queue of eight entries and read the read
buffer in order, one per cycle. The head waits only while the memory data of its own read is in
the keep register, and a refresh write takes the read buffer port first, because a
read answered from memory data and an inbound snoop wait for its data handshake. A direct answer
takes the memory data from the register in which it waits for the keep decision, without a read
buffer access. Up to two answers arrive in a cycle, and they enter the output register or the
seven-entry answer queue behind it. Those eight places cover every credit, so neither path checks
for room. The queue keeps lines and tags in separate arrays, each under 4,096 bits.

The inbound snoop queue (bhm_own_isnp) holds 16 entries, and its ready is registered from the free
count. Each entry is looked up in the CAM and gets one of three results. MISS is answered in the
next cycle, ahead of queued answers. When a snoop of the same line would be handed to the snoop unit
in the cycle of that MISS, the tracker holds it back for a cycle, so the MISS always precedes it.
WAIT parks the entry until the active tracker changes state, and the entry is then looked up again.
HOLD attaches the entry to an owned write, which asks bhm_ord for a release, and the answer follows
the write-back or refresh data handshake, or comes at once.

An answer given by a write goes out in the cycle it is given when no other answer waits and no MISS
is due, and otherwise waits in the answer queue, picked round-robin. No lookup starts while an
answer waits. The MISS of a lookup already under way still goes out first, because it must precede
a later snoop of its line, but each other entry can then send at most one answer, MISS or queued,
ahead of the waiting one, which is therefore sent at most 15 cycles after it was queued, however
fast inbound snoops arrive. The formal proof of the queue (test plan, Formal proofs) shows this
bound with no gap between snoops. A stream of snoops to idle lines can no longer hold a queued
answer back, and a lookup is delayed by one cycle for each answer sent ahead of it.

The tracker is freed at the data handshake of its write-back, in the cycle of the mwr_hs report
when nothing else holds it (an inbound snoop, a release answer on its way or a report not yet sent).
Its completion then waits in a
256-entry queue (bhm_own_cpl) for the memory B, in issue order, and leaves as wcpl. The data
handshake and the B cannot wait, so a write-back is picked only while fewer than 256 picked
write-backs still have their completion in the unit. The queue then has room however long the home
node holds B back or the crossbar holds wcpl back, at the cost that a write-back picked for an
inbound snoop also waits for that room.

The pipeline model (see *Protocol models*) elects in the cycle in which the active tracker leaves,
while the built election takes the four cycles described above. As in the model, a write whose
release request is on its way is not freed until the answer has arrived, even when it has committed
and finished its write-back meanwhile.

Snoop unit
----------

The timer scan, the end stamps and the quarantine end pick are in bhm_snp_tmr, and the result
queue, the address and data RAMs, the output register and the error records in bhm_snp_out.
bhm_snp keeps per tracker an 8-bit generation and the state of its snoop: busy, live, answered,
data taken, MODIFIED, quarantine. A request advances the generation and goes out through an output
register with a skid entry. The combined response and the data beat are registered at the pins and
decoded in the next cycle, the data after the response of the same cycle. Their tracker entry and
generation are read while they are registered, and the decode sees that entry through the table
writes of the same cycle, which are registered and replayed onto it. The timer events read their
entry in the pick stage in the same way, so no decode reads the table. The range check of both
tags and the compare of their tracker indices are also made at the pins and registered with the
inputs, which keeps the data RAM write enable short. A reserved response code
is counted as ILLEGAL, and a tag that is not live, carries an old generation or repeats an answer is
counted as STRAY. The counts are drained into error records. The snoop data is written into a RAM
by tracker and read when the result leaves.

At the snoop handshake the unit stores, per tracker, the cycle counts at which the timeout and the
quarantine end, on a free-running 12-bit count. A scan stage compares one group of 16 trackers per
cycle with their timeout ends, and a pick stage serves the expired entries of that group one per
cycle, timeouts first, before it takes the next group. A timeout is therefore declared at most 15
cycles after it expires, plus one cycle for every other timer event served ahead of it. It is
declared even when the result queue is full, and its result is then queued by a later scan.

Quarantine ends do not pass through the scan. Every tracker compares its end count with the cycle
count in every cycle and registers a due bit, and because a slice makes at most one snoop handshake
per cycle, at most one end falls due in a cycle. The scan also sets the due bit of any end it finds
passed, as a fallback. The due ends are picked lowest tracker first, and the picked end is applied to the table in the
next cycle from the registered entry. A response or data beat of the tracker in decode in that
cycle, or a timer event that queues its owed TIMEOUT, sends the end back to wait. An entry that
still owes its TIMEOUT keeps that result and any late MODIFIED for the timer, which frees it once
they are queued. The end leaves in the next cycle on its own register (qend) and never enters the
result queue, so it can reach the tracker ahead of the tracker's own TIMEOUT or LATE_MOD result. Its
late flag is set while a LATE_MOD result of the tracker is queued, in the RAM read stage or owed,
and the tracker leaves the quarantine only once it has both the TIMEOUT and any announced
LATE_MOD.

.. list-table:: Quarantine end, in cycles after the snoop handshake
   :header-rows: 1
   :widths: 60 40

   * - Step
     - Cycle
   * - latest response or data beat at the pins (response bound), end count matched
     - 1,024
   * - decode of that response or data beat, end picked
     - 1,025
   * - end applied to the table
     - 1,026
   * - quarantine end valid at the tracker
     - 1,027

An end is later by one cycle for every other end picked ahead of it and by two cycles when it is
sent back to wait.

The issue report has its own channel and leaves in the cycle after the snoop handshake, so a slice
can issue one snoop per cycle. The speculative read flag of a snoop stays with it in the output
register, where bhm_mem sees it together with the fabric handshake. A snoop is accepted only while
bhm_mem reports room for speculative reads. The results (MISS, CLEAN, MODIFIED, TIMEOUT, LATE_MOD)
enter a result queue of 256 entries at full size (the tracker count plus 64, rounded up
to a power of two), up to four in a cycle (bhm_snp_resq), in the order they must reach
the tracker. Room for the answer of every live snoop is reserved at issue. A queued result leaves
through two register stages, the second reading the snoop data RAM. An empty queue presents the
first result pushed in a cycle at its head in that cycle, and a result that carries no data and no
error record goes straight to the output register when the first stage is empty, so a MISS reaches
the tracker three cycles after it arrives at the pins. The output register is loaded in every cycle
under registered selects (the RAM read stage, else the queue head), so the queue
head reaches it through no pop decision.

Memory master
-------------

bhm_mem issues reads through an output register with a skid entry, ARID being the tracker. A
speculative read is taken from the outbound snoop channel of the slice in the cycle of its SR
handshake, and is presented in the next cycle when the address register is free. Otherwise it
waits in an eight-entry queue. The skid entry goes first, then the speculative reads, then the
tracker's reads. The room reported to bhm_snp keeps five entries free for the snoops in flight.
RREADY is a register that is high after reset, and R data is registered and passed on without a
stall. A read error is queued with its line address (a line RAM with one entry per tracker) in a
RAM queue (bhm_mem_ramq) of 256 entries at full size, sized like the snoop result queue, and
becomes a record.

Writes wait in a normal queue of four and an urgent queue of two, the urgent queue first. A write
that finds both queues empty is issued in the cycle it is accepted. A write is issued when the AW
register is free, and its data goes into the W register in the same cycle when that register is
free and nothing waits ahead of it, otherwise behind it in a two-entry queue, so W data follows AW
order and AW can run ahead of W when the home node holds W back. AWID is 0. The data handshake is
reported as mwr_hs in the cycle after both AW and W have passed, because a home node that takes W
first cannot order the write before it has the address. Every issued write enters a 256-entry
completion queue in issue order, and B is taken only when a completion is at its head and the error
queue has room. An error on a refresh becomes a REFRESH record, on a write-back a MEM_SLVERR or
MEM_DECERR record and the line's completion code.

Error unit
==========

bhm_err takes one event per cycle, round-robin over the eight sources, each behind a two-entry skid
buffer. An accepted event updates the first-error registers, the record queue and the interrupt
status in the same cycle. The record queue is a head register in front of a 31-entry store. A lost
record counts in a 16-bit overflow count. Every accepted event also pulses the counter of its code.
The grant advances in every cycle and an event is never refused for a full record queue, so a
source that holds an event is granted at least once in 8 cycles. The slice's own round-robin over
its tracker, snoop and memory units loads one output register, which the skid buffer takes at
that rate, so each unit's event queue is popped at least once in 24 cycles. The snoop unit pops a
result that carries a record only while its four-entry event queue has two free entries, which
takes at most two pops (48 cycles) and one more for every such result ahead of it. The interface
specification (Errors) gives the resulting figures.

Registers
=========

bhm_csr decodes the APB transfer in its setup cycle, computes the access in the first access cycle
and ends it in the second. It holds the mode registers, the window table and the drain handshake,
whose DRAINED bit is registered from the idle signals. The 41 counters (bhm_csr_cnt) are flops. The
low word adds the increments of the cycle and its carry reaches the high word one cycle later.

Storage
=======

.. list-table:: Storage per instance
   :header-rows: 1
   :widths: 34 26 14 26

   * - Storage
     - Size
     - Unit
     - Kind
   * - read line buffers
     - 128 x (512 data + 64 poison)
     - bhm_own
     - RAM wrapper
   * - write line buffers
     - 64 x (512 data + 64 strobe)
     - bhm_own
     - RAM wrapper
   * - refresh buffers
     - 64 x (512 data + 64 poison)
     - bhm_own
     - RAM wrapper
   * - CAM keys and tracker state
     - 192 entries
     - bhm_trk
     - flops
   * - inbound snoop queue
     - 16 entries
     - bhm_own
     - flops
   * - snoop data by tracker
     - 192 x (512 data + 64 poison)
     - bhm_snp
     - RAM wrapper
   * - snoop line by tracker
     - 192 x 42
     - bhm_snp
     - RAM wrapper
   * - snoop result queue
     - 256 entries
     - bhm_snp
     - flops
   * - memory write completion queue
     - 256 entries
     - bhm_mem
     - RAM wrapper
   * - write line completions
     - 256 entries
     - bhm_own
     - flops
   * - read error queue and read line by tracker
     - 256 entries, 192 x 42
     - bhm_mem
     - RAM wrapper
   * - speculative read queue
     - 8 entries
     - bhm_mem
     - flops
   * - ordering window
     - 256 entries
     - bhm_ord
     - flops
   * - read line table
     - 256 entries
     - bhm_dat
     - flops
   * - return buffer
     - 192 x (512 data + 64 poison)
     - bhm_dat
     - RAM wrapper
   * - (slice, port) request queues
     - 32 x 4 lines
     - bhm_xbar
     - flops
   * - (slice, port) pulled data queues
     - 16 x 2 lines
     - bhm_xbar
     - flops
   * - write burst table and line map
     - 64 bursts, 256 lines
     - bhm_port
     - flops
   * - read start line stash
     - 2 x (512 data + 64 poison + 2 response)
     - bhm_port
     - flops

The sizes are given for the default tracker counts. The tracker, snoop, own and memory units size
every table by tracker from RD_TRK and WR_TRK, and the snoop result queue and the read error queue
follow their sum.

The block is laid out unit by unit, and a unit past the flow's 40,000 cells is laid out at a smaller
size. The tracker, snoop and own units take 16 read and 8 write trackers, and the crossbar one port
and two slices (Crossbar, Layout size). The port group's units take the sizes that bhm_pkg gives
under the define BHM_LAYOUT_REDUCED: a 128-entry ordering window, 64 read lines and 16 bursts of
each direction. The return buffer then holds 48 slots and the read line table is swept in 16 lanes.
The memory master, the error unit and the register unit are laid out at full size.

Latency budgets
===============

An idle coherent read miss must return its first R beat within 176 cycles of its AR handshake. The
budget is 8 cycles from the AR handshake to the memory AR, 160 cycles of memory round trip and 8
cycles from the memory R to the device R. The memory AR of a speculative read may not come before
the cycle after its SR's snoop handshake, so the snoop handshake must fall within the first 7
cycles.

The tables give each step of the built design with the cycle, counted from the RTL for an idle block
with every ready high, in which its result is first visible. They are not measurements. The read
latency test of ``make test`` (top_perf_read_latency) measures the figure.

.. list-table:: AR handshake (cycle 0) to memory AR
   :header-rows: 1
   :widths: 20 10 70

   * - Unit
     - Cycle
     - Step
   * - bhm_port
     - 1
     - decision stage (window, shape, checks), line issue with the offered table index
   * - bhm_port
     - 2
     - rline register, read table handshake
   * - bhm_xbar
     - 3
     - read queue head visible to the slice, stage 0 of the tracker
   * - bhm_trk
     - 4
     - CAM compare (stage 1)
   * - bhm_trk
     - 5
     - CAM reduce and activation (stage 2)
   * - bhm_trk
     - 6
     - snoop request register (direct from stage 2)
   * - bhm_snp
     - 7
     - outbound snoop register, handshake
   * - bhm_mem
     - 8
     - memory AR, loaded at the snoop handshake

.. list-table:: Memory R handshake (cycle 0) to device R
   :header-rows: 1
   :widths: 20 10 70

   * - Unit
     - Cycle
     - Step
   * - bhm_mem
     - 1
     - R register to the tracker and the line buffers, direct answer decided
   * - bhm_trk
     - 2
     - answer command to bhm_own, memory data in the keep register
   * - bhm_own
     - 3
     - pulled data register
   * - bhm_xbar
     - 4
     - pulled data at bhm_dat
   * - bhm_dat
     - 5
     - answer input register
   * - bhm_dat
     - 6
     - output queue, delivered to the port
   * - bhm_port
     - 7
     - first R beat

The pull has reached the slice long before the memory data, because bhm_dat pulls a line as soon as
it is placed and its ordering point has passed. With the memory AR at cycle 8, a 160-cycle memory
round trip and 7 cycles back to the device, the first R beat comes 175 cycles after the AR
handshake.

An inbound snoop must be answered within 64 cycles. Without a commit backlog the longest wait is a
release of an owned line with a held CPU line: queue and CAM lookup, the release round trip through
the sideband (four registers), an urgent refresh write and its data handshake, and the answer
register. The design review estimated it at about 55 cycles.

Write rate budget
=================

Each port must take at least 0.76 lines per cycle of strictly ordered 256-byte bursts, which is a
burst of four lines every 5.3 cycles. The lines of a port spread evenly over the slices, so each
slice takes a quarter of every port's lines, 0.76 lines per cycle in all. A table sustains its rate
only while the mean time an entry is held stays below the entry count divided by that rate.

.. list-table:: Hold budget at 0.76 lines per cycle on every port
   :header-rows: 1
   :widths: 30 16 22 32

   * - Resource
     - Entries
     - Rate through it
     - Longest mean hold
   * - write burst table (bhm_port)
     - 64 per port
     - 0.19 bursts per cycle
     - 337 cycles, AW handshake to B
   * - ordering window (bhm_ord)
     - 256 lines per port
     - 0.76 lines per cycle
     - 337 cycles, AW handshake to the B of the line's burst
   * - write trackers (bhm_trk)
     - 64 per slice
     - 0.76 lines per cycle
     - 84 cycles, allocation to free
   * - write trackers of one port
     - 24 per slice
     - 0.19 lines per cycle
     - 126 cycles, allocation to free

A window line is reused only after its burst has answered, because the room test keeps the tail
within 256 of the oldest burst in the B unit. The 84 cycles of a write tracker have to hold the
40-cycle snoop round trip, the wait for the older writes of its port, and the commit and write-back
up to the memory W handshake, where the tracker is freed.

``make test TESTS=top_perf_write_rate`` prints the mean and the longest time of every step, for
each port and each slice, taken at the ports of the block and of its units. The table gives port 0
and slice 0 of one run (seed 1, eight agents loading flags and their data from the write streams).
The other slices agree within a few cycles. The other ports differ mainly in the wait for commit,
which grows with the number of releases (201 granted on port 0, 30 on port 2).

.. list-table:: Measured steps of a write line, in cycles (top_perf_write_rate)
   :header-rows: 1
   :widths: 52 16 16 16

   * - Step
     - Port 0 mean
     - Slice 0 mean
     - Longest
   * - AW handshake to line sent to the crossbar
     - 36.4
     - 35.2
     - 134
   * - line sent to tracker allocation
     - 16.3
     - 15.9
     - 117
   * - allocation to snoop issue
     - 3.0
     - 3.0
     - 5
   * - snoop issue to OWNED (with any release and reacquire)
     - 48.3
     - 47.6
     - 239
   * - OWNED to COMMIT
     - 27.5
     - 18.8
     - 185
   * - COMMIT to memory W handshake
     - 8.6
     - 8.6
     - 15
   * - memory W handshake to memory B
     - 20.0
     - 20.0
     - 20
   * - memory B to device B
     - 10.1
     - 9.9
     - 71
   * - write tracker, allocation to free
     -
     - 79.9
     - 256
   * - burst entry and window line, AW handshake to B
     - 170.1
     -
     - 340

After the changes to the snoop result path, the commit path and the free described below, the
same test gives 0.745, 0.763, 0.768 and 0.761 lines per cycle on ports 0 to 3. In slice 0 the
snoop step falls from 47.6 to 45.8 cycles and the commit to memory W handshake from 8.6 to 8.1,
while the wait for commit rises from 18.8 to 22.4, so the write tracker is held 80.3 cycles, as
before. Port 0 still misses by 0.015 lines per cycle.

The burst table and the ordering window are held for about half their budget. The write trackers
are held for about 80 cycles, close to their budget of 84, so the slices limit the rate, and the
ports reach 0.740 to 0.779 lines per cycle. Of the tracker hold, the snoop step takes about 8 cycles
beyond the 40-cycle round trip (input registers, result queue and owned report), and the wait for
commit takes 19 to 28. That wait comes from releases of owned lines to the agents' loads, each of
which stops the port's commits until the line is acquired again, and from the drain of the backlog
behind such a stall at one commit per cycle while new lines keep arriving.

The next table splits the lifetime of a write tracker into the steps of its path through the slice,
counted from the RTL for an idle slice with every ready high and a fabric answering MISS after 40
cycles, as the testbench fabric of the rate test does. Each figure is the number of cycles from the
first cycle of the step to the first cycle of the next. The earlier design is the one measured in
the table above. The first row is that measurement (its mean, 3.0 cycles), because the step lies in
the tracker, which these changes leave alone. The wait for commit is set by bhm_ord and the other
writes of the port, and is only measured.

.. list-table:: Steps of a write tracker, counted from the RTL
   :header-rows: 1
   :widths: 44 24 16 16

   * - Step, from the first cycle named
     - Units
     - Earlier
     - Now
   * - allocation (o_wa) to outbound snoop handshake
     - bhm_trk, bhm_snp
     - 3
     - 3
   * - snoop handshake to combined response at the slice
     - fabric
     - 40
     - 40
   * - combined response to decoded result at the tracker
     - bhm_snp
     - 5
     - 3
   * - decoded result to owned report leaving the slice
     - bhm_trk, bhm_own
     - 2
     - 2
   * - owned report to COMMIT at the slice
     - bhm_xbar, bhm_ord
     - measured
     - measured
   * - COMMIT to write buffer read
     - bhm_own
     - 2
     - 1
   * - write buffer read to AW and W valid
     - bhm_own, bhm_mem
     - 4
     - 3
   * - AW and W handshake to mwr_hs report
     - bhm_mem
     - 1
     - 1
   * - mwr_hs report to free (o_wfree)
     - bhm_own
     - 2
     - 1

The result decode saves two cycles because a result passes an empty result queue in the cycle it is
pushed and a MISS skips the snoop data read. The commit path keeps its new input register and still
saves two cycles, because the write buffer is read from that register and bhm_mem issues a write in
the cycle it is accepted when its queues are empty. The free saves one cycle because a committed
write-back is freed in the cycle its handshake is reported. A write tracker is therefore held five
cycles less, apart from the wait for commit and any queueing for the memory write channel.

Read rate budget
================

Four ports reading 0.76 lines per cycle each over four slices give every slice 0.76 lines per
cycle, so each of its 128 read trackers may be held for at most 168 cycles from one allocation to
the next. A coherent read miss whose pull waits in the slice when its memory data arrives holds its
tracker for the steps below, counted from the RTL for a slice with every ready high.

.. list-table:: Read tracker, stage 0 of its allocation (cycle 0) to its next allocation
   :header-rows: 1
   :widths: 20 14 66

   * - Unit
     - Cycle
     - Step
   * - bhm_trk
     - 0
     - stage 0, tracker taken
   * - bhm_trk
     - 2
     - CAM reduce and activation (stage 2)
   * - bhm_trk
     - 3
     - snoop request register
   * - bhm_snp
     - 4
     - outbound snoop register, handshake
   * - bhm_mem
     - 5
     - memory AR handshake
   * - bhm_mem
     - 5 + M
     - memory R handshake, M cycles after the memory AR handshake
   * - bhm_trk
     - 6 + M
     - direct answer, tracker returned to the pool
   * - bhm_trk
     - 7 + M
     - stage 0, tracker taken again

The home node of the slice testbench presents R 161 cycles after the AR handshake, so a tracker is
held for 168 cycles and 128 trackers carry 0.762 lines per cycle. A read whose pull comes after its
data is answered by the picker and returned from the done state, which holds its tracker two
cycles longer after its answer. On the port side, the crossbar queues per (slice, port) pair and the 192
return slots of bhm_dat keep pulls and answers from waiting behind each other, so the pull of a
line is normally in its slice long before the line's memory data.
