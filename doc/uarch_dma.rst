DMA engine (mar_dma)
====================

``mar_dma`` moves data between the 256-bit AXI4 master port and the scratchpad.
It is split into a command front end (``mar_dma``), a read engine (``mar_dma_rd``) for ``DMA_LOAD`` and ``DMA_DESC``, and a write engine (``mar_dma_wr``) for ``DMA_STORE`` and ``DMA_RECORD``.
The two engines run at the same time and share only the command slots.

::

   hi/lo cmd --> slots --+--> rd split (hi, urgent, lo) --> AR fifos (hi and urgent, lo) --> AR
                         |     trackers[16] <-- R --> beat fifo --> align --> fill fifo --> spad fill
                         |                                          |
                         |                                          +--> desc_beat
                         +--> wr split (hi, lo) --> AW fifo --> AW
                               trackers[8] <-- B     W queue --> beat plan --> spad read
                                                                    spad data --> align --> W fifo --> W

Command front end
-----------------

Every accepted command takes one of eight command slots, which holds its tag, context, port and error flag until the command reports done.
A command is accepted when a slot is free and its engine has no command of the same kind still being split.
The kinds are ``hi`` commands, urgent ``lo`` loads (``DMA_LOAD`` with ``urgent`` set) and plain ``lo`` commands, so an urgent load is taken while a plain load is still being split.
A plain ``lo`` command also needs a second free slot, which keeps the last slot for an urgent load.
The ``hi`` port wins a cycle in which both ports are valid, and at most one command is accepted per cycle.
While ``lo_cmd_ready`` is low, ``lo_cmd_valid`` must stay high but the command may change, so the source can put an urgent load in place of a waiting plain command.
A descriptor fetch is handed to the read engine as one row of 128 bytes, and a record to the write engine as one row of 8 bytes whose data comes from ``imm``.

A slot is finished when no split state and no tracker of either engine refers to it.
Each port reports at most one finished slot per cycle, the lowest first, so commands complete out of order.
``idle`` is high when no slot is in use.
Command ready is low during reset and in the first cycle after it.

Burst split
-----------

The write engine keeps one split state per port and works on the ``hi`` state whenever it holds a command.
The read engine keeps three, for ``hi``, urgent and plain ``lo`` commands, and works on the first of them in that order that holds a command.
The read split issues one AR per cycle.
A burst covers whole destination lines of one row and stays inside one 4 KiB page, so a 1 KiB row is one burst of 32 beats when aligned and 33 when not.
A burst ends at the row end or at the last line that fits before the page boundary.

A line whose source bytes straddle a page boundary is fetched as two one-beat bursts with the same ARID.
Both use one tracker, and AXI ordering within an ID delivers them in order.
Such a line reserves two of the 16 outstanding reads.

A plain ``lo`` burst is split only if afterwards at most 14 reads are outstanding and at most 14 trackers are busy, so plain loads never hold the last two reads or the last two trackers.
A straddling line of an urgent load fits in that reserve.

The write split cuts each row at page boundaries only.
Its bursts start on the beat that holds the first row byte and end on the beat that holds the last.

Urgent loads
------------

``hi`` and urgent bursts wait in one two-entry address queue and plain ``lo`` bursts in another.
The AR channel takes the ``hi`` and urgent queue first.
While an urgent command is in its split state, plain bursts stay in their queue even when the urgent split waits for a tracker.
So from the cycle after an urgent load is accepted until its last burst has been presented, no plain burst is presented on AR.
A plain burst already presented stays there until its handshake, as AXI requires.
Plain bursts in their queue keep their trackers, and the reserve lets the urgent split go on without them.
Bursts already on the bus complete as usual, and R beats of urgent and plain bursts interleave by ID.

An urgent burst is presented on AR no later than 2 cycles after the later of its command's acceptance and the handshake of the AR in progress, provided that no ``hi`` burst waits and a tracker and a read are free.
The reserve makes this hold for the first two bursts of an urgent load whenever no other urgent or ``hi`` reads are open.
Later bursts of a long urgent load take trackers as they are freed, and the plain split gets none of them while an urgent load is being split.
Urgent loads keep their order among themselves, because they share one split state and one queue.
Plain loads resume when no urgent load is left, so a steady stream of urgent loads can hold them back indefinitely.

Read trackers
-------------

A read burst is owned by a tracker whose index is its ARID, so an R beat finds its tracker by index.
The tracker holds the next destination line, the source offset within a beat, the beats and lines still due, and the mask of the row's last line.
The last source beat of every tracker is kept in a 16-entry RAM (``mar_ram_1r1w``), because R beats of different IDs interleave.

.. list-table::
   :header-rows: 1

   * - Beat of a burst
     - Line written
   * - offset 0
     - the beat itself
   * - offset o, first beat
     - none, the beat is kept
   * - offset o, later beat
     - previous beat bytes o to 31, then this beat bytes 0 to o-1
   * - offset o, last beat, no further source byte
     - both the line above and the tail of this beat, in two cycles

The realign stage is registered on both sides.
The first stage looks up the tracker and reads the previous beat, and the second rotates the 512-bit pair by the offset and zeroes the bytes past the row end.
Lines then wait in a four-entry fill buffer for the scratchpad.
Its oldest line is held in a register that drives the scratchpad write, because in the engine that request passes the scratchpad arbiter and a feed port's fetch in the same cycle, and a line that finds the register free is placed there directly.
R beats are accepted only while the fill buffer has room for the lines already in the pipeline.
A tracker is freed when its last line has been accepted by the scratchpad, so a load is done only after all of its fills.

Descriptor beats leave the fill buffer on ``desc_beat`` instead of the scratchpad, with the beat number taken from the line counter.

Write path
----------

The write trackers are indexed by AWID and freed by the B response.
After the AW handshake the burst enters the W queue, which keeps W data in AW order.
The beat planner walks each burst beat by beat, issues a scratchpad read for every beat that needs a new line, and records the shift and the byte strobes of the beat.
A line read is issued only while the six-entry data buffer has room for it, which absorbs the fixed two-cycle read latency and W backpressure.
The align stage joins the current and previous line, shifts them to the external byte address and writes the beat into a two-entry W buffer.
Edge beats of a row carry only the strobes of row bytes.

Errors and abort
----------------

A SLVERR or DECERR response sets the error flag of the command's slot.
A command with its flag set issues no further burst, except the second half of a straddling line that has already started.
Its remaining R data is dropped in the realign stage and never reaches the scratchpad.
Its W beats still owed are sent with zero strobes, except beats that were already in the W buffer when the flag was set.
The W buffer holds two beats and the flag is set in the cycle after the response, so at most two beats keep their strobes, and they are the first sent after the response.
They cannot be cleared, because a presented W beat must not change.

Every SLVERR or DECERR response is also reported on ``err_valid``, ``err_ctx`` and ``err_addr`` one cycle later, for the error capture of ``mar_regs``.
The read engine keeps the address of the next beat of each tracker, which advances by 32 bytes with every beat, so a read error names the 32-byte beat that failed.
The second burst of a straddling line starts exactly 32 bytes after the first, so the same count covers it.
The write engine keeps the AW address of each tracker, so a write error names the burst.
A read and a write error in one cycle report the read.
In the same cycle ``lo_error`` pulses the bit of the sequencer instance named in tag bits 9 and 8 of a failing ``lo`` command, for every error response, so the instance can stop its job before the command reports done.
The command reports done with the error bit once every tracker it owns is free, and other commands continue.

An abort (``abort_valid`` for one cycle with ``abort_ctx``) cancels the low-port commands of that context that have not yet issued a burst, urgent loads included.
Each slot holds an issued bit, which is set when the split of either engine hands a burst of the command to the AR or AW queue.
A burst in the queue always reaches the bus, so a command counts as issued from that cycle on, and a burst handed over in the abort cycle itself makes the command issued.
The abort sets the error flag of every valid low-port slot of ``abort_ctx`` whose issued bit is clear and that hands no burst over in the abort cycle, and of a low-port command of ``abort_ctx`` accepted in that cycle.
The split state of a cancelled command stops at its next turn without a burst, and the command reports done with the error bit, having written nothing.
Every issued command runs to its end as if there were no abort, with all of its bursts, fills and W beats, and reports done as usual.
High-port commands (descriptor fetches and records) are never cancelled.
An abort raises no ``err_valid``, so the error capture in ``mar_regs`` does not see it.

``lo_cancel`` has one bit per sequencer instance, which is named by tag bits 9 and 8 of every low-port command.
While the bit of an instance is high, its low-port commands are cancelled as by an abort.
The error flag is set on every slot of the instance that has not issued a burst and hands none over in that cycle.
A command of the instance offered on the low port is taken in the same cycle, whatever the slots and split states, and is discarded.
It takes no slot and reports no done.
The pool holds the bit from the cycle after a standby is dropped or a job is aborted by software until the instance is idle, so an instance never waits for the DMA to take a command of a job that has ended.

Limits
------

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Reads outstanding
     - ``CFG.MAX_RD`` (16), IDs 0 to 15
   * - Reads and trackers of plain ``lo`` loads
     - 14 reads, 14 trackers
   * - Writes outstanding
     - ``CFG.MAX_WR`` (8), IDs 0 to 7
   * - Burst length
     - 128 beats at most, never across 4 KiB
   * - Command slots
     - 8, of which plain ``lo`` commands take at most 7
   * - Urgent burst on AR
     - 2 cycles after the later of acceptance and the AR handshake in progress
   * - Bursts split per cycle
     - 1 per engine
   * - Read data
     - 1 beat per cycle, except the extra cycle of a last beat that writes two lines

Verification
------------

The unit testbench (``make test-dma``) runs the DMA against an AXI4 memory model with random latency (including 200 cycles), random backpressure on every channel, out-of-order and interleaved R beats, and injected SLVERR and DECERR responses.
A scratchpad model returns read data exactly two cycles after acceptance and applies random ready on both ports.
A byte-level model of memory and scratchpad checks every phase.
Lines of a failing load that follow the failing beat in the same burst must keep their old contents.
After the error response of a failing store, at most two W beats carry strobes and they come before every beat with zero strobes, and the store phase fails unless owed beats with zero strobes were seen.
Every error report must name the address of the error response the memory model sent, in order, with the failing command's context, and every response sent must be reported.
The failing ``lo`` load, store and urgent load carry instance 2, 1 and 2 in their tags.
A ``lo_error`` pulse must come with the error report of such a command, name exactly its instance and come before its done, and each of those phases fails unless it saw exactly one pulse, while every other phase fails on any pulse.
Assertions cover AXI valid stability, the outstanding limits, 4 KiB pages and W beat counts, and that a cancelled command never issues a burst and a high-port command is never cancelled.
In the abort phase the testbench notes the first cycle in which a burst of each command of the aborted context is presented on AR or AW, matched by address.
A command that reports an error must have presented no burst and left its scratchpad lines or memory bytes unchanged, every other command must have completed in full, and a command presented on the bus by the abort cycle must not be cancelled.
High-port commands of the aborted context must complete without error, and any error report fails the run.
The phase fails unless some command is cancelled and some command that was on the bus at its abort completes.
Two faults were planted on copies with the assertions compiled out: an abort that ignores a burst handed over in the abort cycle failed the test, but an abort that also cancels high-port commands passed it, because no descriptor fetch or record was waiting without a burst at any abort, and only the assertion on the abort catches that fault.
A second abort phase was added for it, with AR and AW ready in 15% of cycles so that descriptor fetches and records of the aborted context wait for their bursts.
It aborts the context in the cycle one of its high-port commands is accepted, or while one is accepted and has handed no burst over, eight times each, and fails unless both moments occur.
Mutants M38 and M39 cancel high-port commands in the slots and at acceptance.
With its slow address channels a page-crossing line can hold both of its one-beat bursts in the AR queue under one tracker, so the bound that ``mar_dma_rd`` asserts on that queue counts two entries for such a tracker.

.. list-table::
   :header-rows: 1

   * - Phase
     - Content
   * - directed
     - Loads and stores with odd strides and lengths, 1-byte rows, rows over 4 KiB, the straddling line at 0x0FF0
   * - carry
     - Rows across the carry out of address bit 35
   * - random
     - Six phases of 40 mixed loads, stores, descriptor fetches and records on both ports
   * - error
     - One failing burst among twelve commands, for a load, a store and a descriptor fetch
   * - abort
     - Twelve aborts of one context while another context's loads and stores run, each with six loads and stores and three descriptor fetches or records of the aborted context: once two accepted commands have presented no burst (long latency, every read outstanding), in the cycle a command's first burst is presented on AR or AW, in the cycle a command's first burst enters the address queue, and in the cycle a command is accepted
   * - abort beside the high port
     - Sixteen aborts of one context, each among eight loads and stores of another context, two of its own and four descriptor fetches and four records of its own, alternately in the cycle one of its high-port commands is accepted and while one waits without a burst
   * - throughput
     - A 32 KiB load at 200-cycle latency without backpressure
   * - urgent
     - Three rounds of 40 plain loads of 2 to 3 rows of 2 to 3.5 KiB (96 single-row loads in the last round) at 200-cycle latency, with twelve urgent loads of one or two 1 KiB rows issued one at a time once the plain loads hold 14 reads, with AR ready always, in 10% of cycles, and with 80% ready on every channel
   * - urgent errors and abort
     - Eight urgent loads of up to four rows at any offset queued back to back among 32 plain loads and descriptor fetches, one failing with SLVERR, then eight aborts of the urgent loads' context, alternately in the cycle an urgent load is accepted and in the cycle one presents its first burst
   * - cancel
     - Fifteen cancels of one instance, each among six loads and stores and three descriptor fetches or records tagged with that instance and six loads and stores of another instance, three each while one of its accepted commands has handed no burst over (AR and AW ready in 15% of cycles), in the cycle a command's first burst is presented, in the cycle it enters the address queue, in the cycle a command is taken and while one waits at the low port. The cancel is held until every command of the instance has been offered and is done
   * - reset
     - Reset during traffic, then commands on both ports in the first cycle after it

In the cancel phase every command of the cancelled instance offered while its bit is high must be taken in that cycle, must never hold a slot, report a done or change memory or scratchpad, and every accepted command that had not handed a burst over by the cancel cycle must be cancelled.
The other rules of the abort phase apply, and high-port commands with the instance's tag must complete without error.
The phase fails unless some command is discarded at the port, some accepted command is cancelled and some command on the bus completes.
With seeds 1 and 2 it discarded 76 and 77 commands at the port and cancelled 3 and 3 accepted ones.

With seeds 1 and 2 the abort phase cancelled 4 and 6 commands and completed 13 and 14 commands that were open at their abort, 10 and 8 of which had a burst on the bus by the abort cycle.
A low-port command can be accepted only while its split state is free, so at most one plain load, one urgent load and one store of a context are waiting without a burst when an abort arrives.

Measured with seeds 1 and 2, the 32 KiB load writes 30.8 and 30.9 bytes per cycle from its first to its last line, and 14 reads are outstanding at the peak, the limit of a plain load.
From command to last line the rate is 25.7 and 25.8 bytes per cycle, because the 200-cycle latency of the first burst is included.
The throughput phase fails unless exactly 14 reads are outstanding at the peak, and the urgent phase fails unless 16 are.

The urgent phases identify the command of every AR by its address and count the bursts each urgent load must present from its rows, pages and straddling lines.
In the urgent phase every urgent burst must be presented on AR no later than 2 cycles after the later of its command's acceptance and the previous AR handshake, and an urgent load must be accepted in every cycle it is offered.
In both phases a plain burst must not pass its AR handshake while an urgent load has bursts left, unless it was first presented by the cycle that load was accepted, and an urgent burst must not be presented before an earlier urgent load has presented all of its bursts.
Urgent loads with an expected error or an abort are left out of these two order checks.
The testbench offers an urgent load in place of a plain command that waits at the low port.
The urgent phase fails unless some plain burst of a load accepted before an urgent load is presented after that load's first burst, some plain burst was in progress when an urgent load was accepted, and some urgent load was offered while plain commands held seven slots.
The abort rounds fail unless some urgent load is cancelled and some urgent load that was on the bus at its abort completes.
With seeds 1 and 2 the urgent phase presented 53 and 52 urgent bursts, each at most 2 cycles after its reference, and let 7 and 5 plain bursts that were in progress at an urgent acceptance pass, and the abort rounds cancelled 4 and 5 urgent loads.
Three faults were planted and each failed the test: plain commands allowed the last slot (with its assertion removed), no reserve of reads and trackers (which also fails the throughput phase), and plain bursts let through from their queue while an urgent load is split.
