Scratchpad (mar_spad)
=====================

The scratchpad holds 512 KiB in ``CFG.SPAD_BANKS`` single-port banks of ``CFG.SPAD_BANK_LINES`` lines of 32 bytes.
The banks form two halves, and the ``half`` bit of a line address selects one of them.
Operand A buffers are placed in the lower half and operand B buffers in the upper half, so the two feed streams never contend for a bank.
Every bank is a ``mar_ram_sp`` with a read latency of one cycle and whole-line writes.
Eight requestors share the banks through a crossbar with one arbiter per bank, and each bank serves one access per cycle.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk``, ``rst_n``
     - in
     - Clock and asynchronous active-low reset.
   * - ``req_valid[7:0]``, ``req_ready[7:0]``
     - in, out
     - Request handshake per requestor, indexed by ``mar_spad_port_e``.
   * - ``req[8]``
     - in
     - ``spad_req_t`` per requestor: write enable, line address and 256-bit write data.
   * - ``rsp_valid[7:0]``, ``rsp[8]``
     - out
     - Read data per requestor (``spad_rsp_t``), valid exactly two cycles after the read was accepted.

Address mapping
---------------

Within a half, the low bits of the 13-bit line address select one of the ``SPAD_BANKS/2`` banks and the remaining bits index the bank.
The bank is not taken from the low bits directly.
It is the XOR of every group of bank-select-width bits of the line address, so bit i of the line address is folded onto bank bit i mod 3 in the shipped configuration.
The index is the line address without its low three bits.
Because the map is a bijection, every line has exactly one place.
Eight accesses with a power-of-two stride of up to 1024 lines that start at a multiple of eight strides fall into eight different banks, which covers unit-stride reads, K-major rows and output rows.
A run that starts elsewhere can place two of its lines in one bank where a carry crosses a bit group (lines 31 and 32, for example), and the read-ahead of the feed absorbs this.

A half holds 8192 lines in the shipped configuration and 512 in the small one.
A request to a line at or above the size of the half is a requestor error and is caught by an assertion.

Arbitration
-----------

Requestors 0 to 3 are the feed ports (A0, A1, B0, B1) and have priority over the others.
Requestors 4 to 7 (DMA fill, DMA store read, post read, post write) have a bounded wait.
Each of them has an age counter that counts the cycles its current request has waited.
A request that has waited 8 cycles becomes urgent, and an urgent request beats the feed ports at its bank.
Each bank grants in this order:

1. urgent requests of ports 4 to 7, lowest port first,
2. feed ports, A0 before A1 before B0 before B1,
3. the other requests of ports 4 to 7, in turn starting after the port that last won the bank.

At most three other urgent requests can be ahead of an urgent one, and each of them needs 8 more cycles to become urgent again.
A request on ports 4 to 7 therefore waits at most 11 cycles, so it is accepted no later than the twelfth cycle in which it is presented.
The feed ports have no bound among themselves. A0 and A1 only meet each other, and the feed issues its two reads to different lines.
A feed port that loses a cycle to an urgent request catches up with its second port, because the feed reads ahead.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - t
     - Bank hash, arbitration and ``req_ready``. The granted request is registered per bank.
   * - t+1
     - Bank access.
   * - t+2
     - The read data is selected by the bank recorded for the port and driven on ``rsp`` with ``rsp_valid``.

The bank request registers load only when their bank is granted, and their write data only on a write, so an idle scratchpad does not toggle.
``req_ready`` is a combinational function of the requests and the age counters.

Ordering
--------

Every access passes through the same fixed pipeline, so accesses to one bank reach it in the order they were accepted.
Two accesses to one line are never accepted in the same cycle, because a line lives in one bank.
A read accepted after a write to the same line returns the written data, and a read accepted before it returns the old data.
The responses of a port return in the order of its requests.

Reset
-----

``req_ready`` and ``rsp_valid`` are low while ``rst_n`` is low and in the first cycle after it rises.
A request presented in that first cycle is accepted from the second cycle on.
Reads and writes accepted in the last two cycles before reset may be lost, and bank contents are not cleared.

Verification
------------

The testbench (``dv/spad``) drives all eight ports at once against a line-by-line memory model written from the contract.
It first fills every line through all ports, and then runs phases of 10,000 cycles.
In every phase the feed A and B streams each take one line per cycle from a read-ahead buffer of eight lines, using two ports each.
Their rows are 32 lines apart by a stride of 1 to 256 lines, with A and B at opposite strides.
The other ports run mixed traffic (sequential runs, random lines and lines that the feed is about to read) at moderate load, at full load, and with all four aimed at one line in one half.
Two final phases place every port on one line to force the urgent path.
A reset is applied in the middle of one phase and requests are presented in the first cycle after it.

The test checks every read against the model, the two-cycle latency of every response, the wait bound of ports 4 to 7 and, outside the one-line phases, a feed rate of at least 0.99 lines per cycle per stream.
The results for seeds 11 and 29 are below.

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
   * - Reads checked against the model
     - 793,670 and 792,584
   * - Lowest feed rate in a phase
     - 0.9994 lines per cycle (the first phase, which includes the start of the streams)
   * - Feed rate with four ports on one line of the same half
     - 1.0000 lines per cycle in every phase
   * - Longest wait on ports 4 to 7
     - 8 cycles (bound 11)

RAM wrappers
------------

Every array above 4,096 bits is built from ASAP7 macros through ``mar_ram_sp`` or ``mar_ram_1r1w``.
With ``MAR_FAKERAM`` defined (synthesis does), the wrappers instantiate the macros, and without it they use flop models, which simulation keeps.

.. list-table::
   :header-rows: 1

   * - Array
     - Wrapper
     - Full configuration
     - Small configuration
   * - Scratchpad bank
     - ``mar_ram_sp``, 256 bits
     - 4 x ``fakeram7_256x256`` per bank, 64 in all
     - 1 x ``fakeram7_256x256`` per bank, 4 in all
   * - Descriptor buffer of ``mar_cmd``
     - ``mar_ram_1r1w``, 256 bits
     - 2 x 4 ``fakeregfile_128x64`` (256 words)
     - 6 x ``fakeregfile_32x46`` (32 words)
   * - Line buffer of ``mar_post``
     - ``mar_ram_1r1w``, 256 bits
     - 6 x ``fakeregfile_32x46`` (32 words)
     - 6 x ``fakeregfile_32x46`` (32 words)

``mar_ram_1r1w`` tiles 64-bit columns and 128-word rows (64 words when the depth fits, and 46-bit columns of 32 words when the depth is 32 or less), pads the last column and selects the read row with a register taken at the read.
Both wrappers read in one cycle. With the macros, read data is only defined in the cycle after a read, and a read of the word written in the same cycle is undefined, so ``mar_ram_1r1w`` asserts that the two ports never meet on one address.
The flop model of ``mar_ram_1r1w`` returns the old word in that case and holds read data between reads.

The simulation models of the four macros are in ``dv/ram``.
They follow the pins of the macro libraries and drive unknown data where the libraries leave the output undefined, so a user that relies on held data fails in simulation.
``make test-ram`` runs random reads and writes on both wrappers in the sizes above and a padded 384 x 72 shape, once on the flop models and once on the macro models, against a reference array in the testbench.
``make test-spad`` runs its first seed a second time on the macro model of the banks.

One array above 4,096 bits remains flops and is not behind a wrapper.
Each feed transposer holds 2 x 8,192 bits with 64 read ports, which no macro offers.
The full-size synthesis raises the flow's memory limit to 16,384 bits to let it through.

