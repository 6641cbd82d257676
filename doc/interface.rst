Interface
=========

kaolin-bpd decodes the X and Z detector streams of up to four quantum LDPC code blocks of one code, time-sliced on one engine. The build parameter ``KAO_BLOCKS`` (``Blocks``, 1 to 4) sets their number. Each block has its own syndrome and frame streams, which are port arrays indexed by the block (``syn_tdata_i[b]``, for example), and its own register bank. You feed it syndrome rounds on a 128-bit AXI4-Stream, configure it over APB4 from an image in host memory, and read Pauli-frame updates from a 32-bit AXI4-Stream. Windows that do not converge are copied to an escalation ring in host memory. Every port is synchronous to ``clk_i``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 8 8 60

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk_i``
     - in
     - 1
     - Core clock, 533 MHz
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low, released inside through a three-flop synchronizer
   * - ``test_en_i``
     - in
     - 1
     - Scan test enable. Forces the engine clock gate open and bypasses the reset synchronizer. Tie to 0 in operation
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``paddr_i``
     - in
     - 12
     - APB4 byte address
   * - ``pwdata_i``, ``prdata_o``
     - in, out
     - 32
     - APB4 data
   * - ``pstrb_i``
     - in
     - 4
     - APB4 write strobes. Byte lanes with a clear strobe are not written
   * - ``pprot_i``
     - in
     - 3
     - Ignored
   * - ``pready_o``, ``pslverr_o``
     - out
     - 1
     - APB4 response. ``pready_o`` is high in every access phase, so every access takes two cycles
   * - ``syn_tvalid_i``, ``syn_tready_o``, ``syn_tlast_i``
     - in, out, in
     - Blocks
     - Syndrome stream handshake of each block. TLAST marks the last beat of a round
   * - ``syn_tdata_i``
     - in
     - Blocks x 128
     - Measurement word of one basis. Bit ``i * 64 + c`` is block row ``i``, lane ``c``
   * - ``syn_tuser_i``
     - in
     - Blocks x 19
     - ``[15:0]`` round number, ``[16]`` basis (0 X, 1 Z), ``[17]`` final (readout round), ``[18]`` last (last syndrome round)
   * - ``frm_tvalid_o``, ``frm_tready_i``, ``frm_tlast_o``
     - out, in, out
     - Blocks
     - Frame stream handshake of each block. TLAST marks the last beat of a window
   * - ``frm_tdata_o``
     - out
     - Blocks x 32
     - Frame beat, see below
   * - ``frm_tuser_o``
     - out
     - Blocks x 3
     - ``[0]`` basis, ``[2:1]`` beat kind (0 status, 1 round, 2 correction)
   * - ``m_axi_*``
     - 
     - 
     - AXI4 manager, 32-bit address, 64-bit data, 2-bit ID. All five channels, with AxLEN, AxSIZE, AxBURST, AxCACHE, AxPROT. No lock, QoS, region or user signals
   * - ``irq_o``
     - out
     - 1
     - Level interrupt, high while any enabled bit of IRQ_STATUS is set

Port timing
~~~~~~~~~~~

The block is timed on the assumption that the flops outside it which drive its inputs and take its outputs are clocked from the source of ``clk_i``, with the same period and phase, and that their clock edge arrives 316.9 ps after the edge at ``clk_i`` at both corners. That is the smallest insertion delay measured on the block's own clock tree (fast corner, 1-lane layout), so the model places your flops at the start of that tree. The same assumption holds for the setup and the hold check of every port.

The budgets below are given for the period of 1,876 ps. An input delay is the time from the clock edge at your flop to the arrival at the port. An output delay is the time that your side needs after the port, its longest path plus setup for the maximum and its shortest path minus hold for the minimum.

.. list-table::
   :header-rows: 1
   :widths: 22 40 19 19

   * - Group
     - Ports
     - Minimum delay
     - Maximum delay
   * - APB4
     - ``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i``, ``pwdata_i``, ``pstrb_i``, ``pprot_i`` in, ``prdata_o``, ``pready_o``, ``pslverr_o`` out
     - 93.8 ps (5 %)
     - 375.2 ps (20 %)
   * - Syndrome AXI4-Stream
     - ``syn_tvalid_i``, ``syn_tlast_i``, ``syn_tdata_i``, ``syn_tuser_i`` in, ``syn_tready_o`` out
     - 93.8 ps (5 %)
     - 375.2 ps (20 %)
   * - Frame AXI4-Stream
     - ``frm_tready_i`` in, ``frm_tvalid_o``, ``frm_tlast_o``, ``frm_tdata_o``, ``frm_tuser_o`` out
     - 93.8 ps (5 %)
     - 375.2 ps (20 %)
   * - AXI4 manager
     - ``m_axi_*``, both directions
     - 93.8 ps (5 %)
     - 375.2 ps (20 %)
   * - Interrupt
     - ``irq_o``
     - 93.8 ps (5 %)
     - 375.2 ps (20 %)
   * - Test enable
     - ``test_en_i``
     - 93.8 ps (5 %)
     - 375.2 ps (20 %)
   * - Reset
     - ``rst_ni``
     - Not timed
     - Not timed

``rst_ni`` is not timed, because its assertion is asynchronous and its release passes through the reset synchronizer. If your flops are clocked later than 316.9 ps after the edge at ``clk_i``, the input setup and output hold checks lose the difference, and if they are clocked earlier, the input hold and output setup checks lose it.

Syndrome stream
---------------

Each syndrome round carries two beats, the X measurement word and then the Z measurement word, with TLAST on the Z beat. The readout round carries one beat in the memory basis, with ``final`` and TLAST set. The control system should set ``last`` on both beats of the last syndrome round. The other basis then knows its last round when that round arrives, so its last windows are timed from the arrival and not from the readout beat. A stream that leaves ``last`` clear everywhere is still legal, and its last rounds are set by the readout beat or by STOP. Round numbers count modulo 65,536. The first beat after RUN must carry round 0, and every later round must carry the previous round number plus one, modulo 65,536. The first round is recognized by its position after RUN, not by its number, so the count may wrap in a long experiment.

Rounds are paced at one every 533 cycles. The first beat of a round may arrive up to 80 cycles earlier or later than 533 cycles after the first beat of the round before it (the pacing jitter), and the control system may pause between syndrome rounds. The pacing rule applies while TREADY is high. Rounds held back while TREADY was low may follow at the spacing that TREADY allows. In a stream that leaves ``last`` clear, the readout beat must arrive at most 613 cycles after the first beat of the last syndrome round, which is one round plus the pacing jitter. The 4,264-cycle commit limit then holds in both bases, although the other basis learns its last round only from the readout beat. A stream that sets ``last`` may send the readout beat at any time after the last syndrome round, because the windows of the other basis are timed from the flagged round and the windows of the memory basis that hold the readout round are timed from the readout beat.

A later readout beat in a stream that leaves ``last`` clear is outside the specification. The block decodes the stream by the same rules, but the windows of the other basis that hold its last round are timed from the readout beat, so they can commit more than 4,264 cycles after that round arrived, by as much as the readout beat is late beyond 613 cycles. CNT_MAX_LATENCY counts from the same reference and does not show the excess.

A beat is a sequence error when any of these hold:

* its round number is not the expected one,
* its basis is not the expected one (X first, then Z),
* TLAST is set on an X beat of a syndrome round, or clear on a Z beat or on a readout beat,
* ``final`` is set on a beat that is not in the memory basis at the start of a round,
* ``last`` is set on a readout beat,
* ``last`` on the Z beat of a syndrome round differs from ``last`` on its X beat,
* a syndrome beat arrives after a round with ``last`` set (only the readout beat may follow it),
* any beat arrives after the readout round.

A sequence error drops the beat, sets STATUS.SEQ_ERR and IRQ_STATUS.SEQ_ERR, and halts the ingress. While halted, TREADY is high and every beat is dropped. Windows that can still complete with the rounds already received are decoded. CTRL.STOP then flushes the rest.

TREADY is low while the block is not in the RUNNING state and while reset is asserted. In RUNNING, TREADY is low when the detector FIFO of the expected beat's basis is full (at the start of a round, when either the X FIFO or the memory-basis FIFO is full, because the beat may be the readout beat). A cycle in RUNNING with TVALID high and TREADY low, in which a beat is held back by a full FIFO, is counted in CNT_BACKPRESSURE and sets STATUS.BACKPRESSURE for the cycle after it, and IRQ_STATUS.BACKPRESSURE is raised when STATUS.BACKPRESSURE rises. A full FIFO with TVALID low, for example while the control system pauses between rounds, sets none of them, and neither does a beat that waits while the block is not RUNNING, such as the first beat of the next experiment while the block is DRAINING. In no-stall mode (CTRL.NOSTALL) TREADY stays high and a beat that finds its FIFO full is dropped, which sets STATUS.OVERFLOW and IRQ_STATUS.OVERFLOW and halts the ingress as a sequence error does.

Frame stream
------------

For each window of each basis the block emits one status beat and then one beat per committed round. In debug mode 24 correction beats follow each round beat. CTRL.DEBUG is sampled when the window ends, that is, in the cycle in which its decoding finishes (or in which it is found to need none), and that sample decides whether the window's corrections are sent. TLAST is set on the last beat of the window. Windows of one basis leave in window order. The two bases interleave by window in the order in which their windows are committed, so a consumer must sort by ``frm_tuser_o[0]``.

At commit the block copies the whole window's frames into a record of its basis and releases the window buffer at once, so debug mode does not slow decoding. Each basis has one record. A window waits at commit only while the record of its own basis still holds frames that have not left, in either mode, and never for the other basis. After a debug window, the deadline of the next window of its basis sets aside the longest such wait with a consumer that holds TREADY high for each later window, so the 4,264-cycle commit limit holds in debug mode too. A consumer that withdraws TREADY loses nothing. It delays commits only through these waits and the output FIFO.

.. list-table:: Status beat (kind 0)
   :header-rows: 1

   * - Bits
     - Field
   * - 9:0
     - Window index modulo 1,024 (window ``k`` holds rounds from ``4k``)
   * - 10
     - CORRELATED (the committed decision came from phase 2 of correlated mode, see Correlated mode in the decoding chapter). Always 0 with the mode clear
   * - 11
     - STORE_ERR (an uncorrectable or parity error was found in a read that fed the window, see Store errors)
   * - 20:12
     - Iterations, summed over legs, phase 2 included
   * - 24:21
     - Legs started, phase 2 included
   * - 25
     - Converged
   * - 26
     - Unconverged
   * - 27
     - Watermark cut
   * - 28
     - Deadline cut. Bits 27 and 28 are both set when both cuts end the window at the same iteration boundary
   * - 29
     - Skipped (all-zero syndrome)
   * - 30
     - Final window of the basis
   * - 31
     - Escalated (unconverged, with the escalation ring enabled). The record can still be dropped later, which only the counters show

.. list-table:: Round beat (kind 1)
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - Frame update: XOR of the observable masks of the round's committed faults
   * - 31:16
     - Round number modulo 65,536

Correction beat ``n`` (kind 2, ``n`` from 0 to 23) holds the committed fault bits ``32n`` to ``32n + 31`` of the round, where fault bit ``j * 64 + c`` is block column ``j``, lane ``c``.

The output FIFO holds 16 beats. When it is full the commit stage waits, and the engine waits behind it, so TREADY can be withdrawn for any time without loss. A consumer that holds TREADY low long enough will fill the detector FIFOs and back-pressure the syndrome stream.

Flagged windows
~~~~~~~~~~~~~~~

A window is flagged STORE_ERR when a read that feeds it finds an uncorrectable SECDED error or a parity error in a protected store. Such a window is never reported as converged, even when it found a solution, because the error may have changed its solution. Its status beat has bit 11 and bit 26 (unconverged) set and bit 25 (converged) clear. The window commits its decision as it was read, corrected where the code allows, and its frame updates are formed from the observable masks as read, so they can be wrong. It is escalated when the escalation ring is enabled (bit 31), and it forwards its residual to the next window of its basis like any unconverged window, unless it is the final window of its basis. A skipped window that is flagged keeps bit 29 and also carries bits 11 and 26.

A read feeds a window when it serves that window's decode (detector rounds loaded into its buffer, priors, strengths, posteriors, messages and solution stores during its passes) or its commit read (committed decision words and observable masks). The flag is decided when the window's frame record closes, after the checks of the last column's words, so an error found late in the commit read still flags the window that the read fed. Escalation and the forward are decided at release, which follows the close. A read that cannot feed the window, such as a read for the next window of the basis, flags another window or none. An iteration that was issued ahead of the converged verdict of its leg is abandoned, and its reads flag no window. Errors found while the block is loading a configuration or is idle flag no window. Every check, corrected or not, is counted and logged as described under Registers and Errors. A single-bit error that the code corrects flags nothing, and the frames are then identical to those of a run without it.

AXI4 manager
------------

Image reads are INCR bursts of 64-bit beats that never cross a 4 KB boundary, with up to 4 read bursts outstanding on ARID 0. Escalation writes are one INCR burst of 17 beats per record on AWID 1, with all byte strobes set. Up to 4 × ``Blocks`` write bursts can be outstanding on AWID 1 (the depth of the escalation queue), and the address and data of a record can go out before the response of the previous one. Because every write uses one ID, the interconnect must return the write responses in order. AxCACHE is 0b0011 and AxPROT is 0. An SLVERR or DECERR read response rejects the image with code BUS.

An SLVERR or DECERR write response sets STATUS.DMA_ERR and IRQ_STATUS.DMA_ERR. The record of that response is discarded, and it is counted neither as written nor as dropped. No new write starts until every write still in flight has been answered, and those responses are ignored. A write whose address goes out in the cycle after the error response is taken counts as still in flight, so its response is ignored as well. The records of those writes are then written again, starting at the slot of the failed record, so ESC_PROD never passes a slot that does not hold a complete record.

Registers
---------

Registers are 32 bits wide at word addresses. The APB space holds a global map at 0x000 and one register bank for each code block, the bank of block ``b`` at 0x100 × (``b`` + 1), so block 0 is at 0x100 and block 3 at 0x400. The global map holds the configuration, the escalation ring, the shared settings and the store checks, and a bank holds the commands, status, interrupts and counters of its own block. VERSION gives the number of blocks of the build.

An access to an address not listed here, to a bank of a block that the build does not have, a write to a read-only register, or a read of a write-only register completes with PSLVERR and has no effect. Reserved bits read as 0. The read data is selected in the setup phase and held for the access phase, so a read returns the register value at the setup phase. A write takes effect at the end of its access phase and is seen by a read whose setup phase follows.

Global map
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 12 52

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4B414F42
     - Block identifier
   * - 0x004
     - VERSION
     - RO
     - 0xN0010004
     - ``[31:28]`` Blocks (1 to 4, the N of the reset value), ``[27:16]`` major, ``[15:0]`` minor. Release 1.1 added the last-round flag and CNT_FORWARDS, release 1.2 the store checks (ECC_LOG, CNT_ECC_CORR, CNT_ECC_UNCORR and the interrupts ECC_CORR and STORE_ERR), release 1.3 correlated mode (image version 2, CORRELATED in the status beat and the escalation header, CNT_CORR_LEGS and CNT_CORR_WINS), and release 1.4 the time-sliced blocks (the Blocks field, the block banks, CNT_ENGINE_BLOCK and the context in ECC_LOG)
   * - 0x008
     - CTRL
     - RW
     - 0
     - ``[0]`` LOAD (write 1 to request, read 0). The other bits are reserved
   * - 0x00C
     - STATUS
     - RO
     - 0
     - ``[1:0]`` state (0 IDLE, 1 LOADING, 2 RUNNING while any block is RUNNING or DRAINING), ``[2]`` CFG_VALID, ``[7]`` DMA_ERR, ``[8]`` ENGINE_ACTIVE
   * - 0x010
     - CFG_BASE
     - RW
     - 0
     - Image address in host memory, 8-byte aligned
   * - 0x014
     - CFG_LEN
     - RW
     - 0
     - Image length in bytes, must be 9,808
   * - 0x018
     - CFG_STATUS
     - RO
     - 0
     - ``[0]`` CFG_DONE, ``[1]`` CFG_ERR, ``[12:8]`` error code, ``[26:16]`` image word index of the error
   * - 0x020
     - ESC_RING_BASE
     - RW
     - 0
     - Ring address, 256-byte aligned (bits ``[7:0]`` read 0)
   * - 0x024
     - ESC_RING_SIZE
     - RW
     - 0
     - ``[15:0]`` number of 256-byte slots. 0 disables escalation
   * - 0x028
     - ESC_PROD
     - RO
     - 0
     - ``[15:0]`` producer index, advanced by the decoder and cleared by LOAD
   * - 0x02C
     - ESC_CONS
     - RW
     - 0
     - ``[15:0]`` consumer index, advanced by firmware
   * - 0x030
     - FIFO_WMARK
     - RW
     - 48
     - ``[6:0]`` watermark in rounds (0 to 64), compared with the FIFO fill of each block
   * - 0x034
     - DEADLINE
     - RW
     - 3,420
     - ``[15:0]`` decoding budget of a window in cycles from its deadline reference, less a share for each later window of its basis once the last round is known, and less 160 cycles for each running block beyond the first (see Cuts in the decoding chapter). With one block running, the reset value leaves 844 cycles of the 4,264-cycle limit. Of these, 613 cycles wait for the readout beat of a stream that leaves ``last`` clear, from which the other basis learns its last round, and 231 cycles take the last iteration, the final pass and the commit of the last window. A stream that sets ``last`` needs no time for the readout beat, but the reset value applies to it as well. Compared with a budget that waits only one round (3,500 cycles), every window decodes up to 80 cycles less, 60 with one later window and 40 with two, which is less than one iteration
   * - 0x038
     - IRQ_STATUS
     - W1C
     - 0
     - ``[10:0]`` global causes (see Interrupts), ``[16 + b]`` summary of block ``b`` (read-only)
   * - 0x03C
     - IRQ_ENABLE
     - RW
     - 0
     - Same bits as IRQ_STATUS
   * - 0x040
     - IRQ_TEST
     - WO
     - 0
     - Writing 1 to a global cause sets that bit of IRQ_STATUS. The summary bits cannot be set this way
   * - 0x044
     - CLK_CTRL
     - RW
     - 0x1
     - ``[0]`` GATE_EN (engine clock gated when idle), ``[1]`` FORCE_ON (engine clock always running)
   * - 0x050
     - ECC_LOG
     - RW
     - 0
     - ``[0]`` VALID (write 1 to clear the log), ``[1]`` UNCORR (1 for an uncorrectable or parity error, 0 for a corrected error), ``[7:4]`` STORE, ``[27:16]`` ADDR, ``[30:28]`` CTX (see Store errors)
   * - 0x0A8
     - CNT_ENGINE_ACTIVE
     - RO
     - 0
     - Cycles with the engine clock enabled while any block is RUNNING or DRAINING
   * - 0x0AC
     - CNT_TOTAL
     - RO
     - 0
     - Cycles in which any block is RUNNING or DRAINING
   * - 0x0C4
     - CNT_ECC_CORR
     - RO
     - 0
     - Protected RAM words read with a corrected error, summed over the units
   * - 0x0C8
     - CNT_ECC_UNCORR
     - RO
     - 0
     - Protected RAM words read with an uncorrectable error or a parity error, summed over the units

CNT_ENGINE_ACTIVE and CNT_TOTAL clear at the first RUN of any block after a LOAD and at no other RUN, so the engine fraction of the whole decoder covers every block started since the image was loaded. CNT_ECC_CORR and CNT_ECC_UNCORR clear only at reset and count in every state. In the global map, the other counter offsets, FIFO_LEVEL (0x048) and LAST_ROUND (0x04C) answer with PSLVERR.

Block bank
~~~~~~~~~~

The offsets below are relative to the base of the bank. Every block has the same bank, and nothing that you write to one bank changes another block.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 12 52

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x008
     - CTRL
     - RW
     - 0
     - ``[1]`` RUN, ``[2]`` STOP (write 1 to request, read 0), ``[4]`` DEBUG, ``[5]`` NOSTALL. Bit 0 is reserved
   * - 0x00C
     - STATUS
     - RO
     - 0
     - ``[1:0]`` state (0 IDLE, 2 RUNNING, 3 DRAINING), ``[3]`` BACKPRESSURE (a beat held back by a full FIFO: TVALID high and TREADY low in RUNNING in the cycle before), ``[4]`` OVERFLOW, ``[5]`` SEQ_ERR, ``[6]`` HALTED, ``[9]`` DRAINED (both last rounds known and no window, frame or escalation record of the block in flight, clear after reset and from RUN until then)
   * - 0x038
     - IRQ_STATUS
     - W1C
     - 0
     - The block causes of the Interrupts table
   * - 0x03C
     - IRQ_ENABLE
     - RW
     - 0
     - Same bits as IRQ_STATUS
   * - 0x040
     - IRQ_TEST
     - WO
     - 0
     - Writing 1 to a block cause sets that bit of IRQ_STATUS
   * - 0x048
     - FIFO_LEVEL
     - RO
     - 0
     - ``[6:0]`` X FIFO rounds, ``[22:16]`` Z FIFO rounds
   * - 0x04C
     - LAST_ROUND
     - RO
     - 0
     - ``[15:0]`` last round of X, ``[31:16]`` last round of Z, valid once the ``last`` flag, the readout round or STOP has set them
   * - 0x080 to 0x0D0
     - counters
     - RO
     - 0
     - See below, except 0x0C4 and 0x0C8, which answer with PSLVERR

The counters of a bank are 32 bits, count the events of their own block from its RUN (which clears them and no other block's) and wrap. A window result and a released window are given to the block that owns their context (context ``c`` belongs to block ``c`` / 2). Each counter shows its events a few cycles late, as given under Counter timing.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Counts
   * - 0x080
     - CNT_ROUNDS
     - Rounds taken into the FIFOs (beats with TLAST), not the beats dropped by a halted ingress
   * - 0x084
     - CNT_WINDOWS
     - Windows committed, both bases
   * - 0x088
     - CNT_CONVERGED
     - Windows flagged converged
   * - 0x08C
     - CNT_UNCONVERGED
     - Windows flagged unconverged
   * - 0x090
     - CNT_SKIPPED
     - Windows skipped as all-zero
   * - 0x094
     - CNT_ITERATIONS
     - Iterations, summed over windows
   * - 0x098
     - CNT_LEGS
     - Legs, summed over windows
   * - 0x09C
     - CNT_WM_CUTS
     - Windows with the watermark-cut flag, including those that also carry the deadline-cut flag
   * - 0x0A0
     - CNT_DL_CUTS
     - Windows with the deadline-cut flag, including those that also carry the watermark-cut flag
   * - 0x0A4
     - CNT_BACKPRESSURE
     - Cycles in RUNNING with TVALID high and TREADY held low by a full FIFO
   * - 0x0A8
     - CNT_ENGINE_BLOCK
     - Cycles in which a beat of one of the block's contexts issues to the engine
   * - 0x0AC
     - CNT_CYCLES
     - Cycles in which the block is RUNNING or DRAINING
   * - 0x0B0
     - CNT_SRAM
     - RAM read and write enables made for the block (its FIFOs, its contexts' engine, table, solution and conditioning accesses and its commit reads), one per RAM instance per cycle
   * - 0x0B4
     - CNT_ESCALATIONS
     - Escalation records of the block written (write response OKAY)
   * - 0x0B8
     - CNT_ESC_DROPS
     - Escalation records of the block dropped (queue full, or ring full)
   * - 0x0BC
     - CNT_MAX_LATENCY
     - Largest cycle count from a window's deadline reference (the arrival of its last round, or the cycle in which that round became known as the last) to its commit, both as given under Counter timing
   * - 0x0C0
     - CNT_FORWARDS
     - Windows that forwarded a residual (unconverged windows that are not the last of their basis)
   * - 0x0CC
     - CNT_CORR_LEGS
     - Phase-2 legs started in correlated mode (included in CNT_LEGS)
   * - 0x0D0
     - CNT_CORR_WINS
     - Windows that committed a phase-2 solution (status beat bit 10)

CNT_ENGINE_BLOCK divided by CNT_CYCLES gives the engine fraction of one block over its own run, and CNT_ENGINE_ACTIVE divided by CNT_TOTAL that of the whole engine.

Counter timing
~~~~~~~~~~~~~~

Every event is registered on its way to its counter, so the counter moves a fixed number of cycles after the cycle of the event, as the table gives. Because a read returns the value at its setup phase, it shows the event when its setup phase is at least that many cycles after the event, and otherwise the next read shows it. For example, a read whose setup phase is two cycles after the handshake of a TLAST beat returns CNT_ROUNDS without that round, and a read one cycle later includes it.

.. list-table::
   :header-rows: 1
   :widths: 34 54 12

   * - Counter
     - Event
     - Cycles
   * - CNT_ROUNDS
     - Handshake of a syndrome beat with TLAST set that is taken into a FIFO
     - 3
   * - CNT_BACKPRESSURE
     - A cycle in RUNNING with TVALID high and TREADY held low by a full FIFO
     - 3
   * - CNT_WINDOWS, CNT_SKIPPED, CNT_ITERATIONS, CNT_LEGS, CNT_WM_CUTS, CNT_DL_CUTS, CNT_CORR_WINS
     - The commit stage takes the window's result, 15 cycles before the window's commit
     - 2
   * - CNT_CONVERGED, CNT_UNCONVERGED, CNT_FORWARDS
     - The window's commit
     - 2
   * - CNT_MAX_LATENCY
     - The window's commit
     - 3
   * - CNT_ENGINE_BLOCK, CNT_CORR_LEGS
     - A beat of one of the block's contexts issues to the engine (for CNT_CORR_LEGS, the first beat of a phase-2 injection pass)
     - 2
   * - CNT_SRAM
     - A RAM read or write enable
     - 3
   * - CNT_ESCALATIONS
     - Handshake of the OKAY write response of the record
     - 3
   * - CNT_ESC_DROPS
     - The record reaches the escalation queue while the queue or the ring is full, or, for a record that met an uncorrectable error in the queue, the handshake of its OKAY write response
     - 3
   * - CNT_CYCLES, CNT_TOTAL
     - A cycle in which the block, or for CNT_TOTAL any block, is RUNNING or DRAINING
     - 1
   * - CNT_ENGINE_ACTIVE
     - A cycle with the engine clock enabled while any block is RUNNING or DRAINING
     - 2

Drops of one block in the same cycle are counted one per cycle, in the cycles that follow. CNT_ECC_CORR and CNT_ECC_UNCORR show the reports of the units as given under Store errors. CNT_CYCLES returns the number of the block's RUNNING and DRAINING cycles before the setup phase of the read, so a read whose setup phase directly follows the access phase of the RUN write returns 0. CNT_TOTAL counts in the same way from the first RUN after a LOAD.

The commit of a window is its release. It ends the count of CNT_MAX_LATENCY and the 4,264-cycle commit limit. The status beat of the window is presented on its frame stream (TVALID high) 3 cycles after the commit when the stream has taken every beat of the block's earlier windows before that cycle, and later otherwise.

The deadline reference of a window is the arrival of its last round. For a window that holds the last round of its basis, it is the later of that arrival and the cycle in which the round became known as the last, unless the window commits no later than that cycle, in which case it keeps the arrival. The cycles at the ports are these:

* A round arrives in a basis in the cycle after its beat of that basis (the X beat, the Z beat or the readout beat) is written into the FIFO. The write takes place in the cycle after the handshake, so the arrival is 2 cycles after the handshake when the write does not wait.
* The write waits one cycle for each cycle in which the window loader reads the FIFO, until a later beat is accepted. The loader reads a round, once for each window buffer that is ready for it, from the third cycle after the handshake of its beat. A Z beat whose handshake comes exactly 2 cycles after that of its X beat therefore arrives 3 cycles after its handshake. After a commit, the loader also reads the rounds already received for the window that takes over the freed buffer, one per cycle.
* The readout beat sets the last round of the other basis, unless the ``last`` flag has set it, and that round is known from the cycle after the handshake. A round set by the flag is known from the cycle after the handshake of the flagged beat, which is always before it arrives.
* A STOP write sets every last round still unknown, which is known from the cycle after the access phase of the write.

For a window whose status beat comes 3 cycles after its commit, CNT_MAX_LATENCY therefore takes the cycle of the status beat, less 3, less the reference cycle.

Interrupts
~~~~~~~~~~

Each cause sets its bit in the IRQ_STATUS register that holds it, global causes in the global map and block causes in the bank of their block. A write of 1 to a bit of IRQ_TEST in the same map or bank sets it too. A bit stays set until you write 1 to it in that IRQ_STATUS. Bit 16 + ``b`` of the global IRQ_STATUS is the summary of block ``b``. It is high while any bit is set in both IRQ_STATUS and IRQ_ENABLE of that bank, and it clears when those bits are cleared, not by a write to the global IRQ_STATUS. ``irq_o`` is high while any bit, summaries included, is set in both the global IRQ_STATUS and the global IRQ_ENABLE, one cycle after the bit is set. To take a block's interrupt, you enable the cause in its bank and the summary bit of the block in the global IRQ_ENABLE.

.. list-table::
   :header-rows: 1
   :widths: 8 18 12 62

   * - Bit
     - Name
     - Held in
     - Set by
   * - 0
     - CFG_DONE
     - Global
     - A load that ends with the image accepted
   * - 1
     - CFG_ERR
     - Global
     - A load that ends with the image rejected
   * - 2
     - BACKPRESSURE
     - Block
     - A beat first held back by a full FIFO of the block (STATUS.BACKPRESSURE rising)
   * - 3
     - OVERFLOW
     - Block
     - STATUS.OVERFLOW of the block rising
   * - 4
     - SEQ_ERR
     - Block
     - STATUS.SEQ_ERR of the block rising
   * - 5
     - DMA_ERR
     - Global
     - A write error response
   * - 6
     - DRAINED
     - Block
     - DRAINING of the block returning to IDLE
   * - 7
     - ESC_DROP
     - Block
     - An escalation record of the block dropped
   * - 8
     - CMD_ERR
     - Both
     - In the global map, a refused LOAD. In a bank, a refused RUN or STOP of the block (see Block states and commands)
   * - 9
     - ECC_CORR
     - Global
     - A cycle in which a unit reports a word read with a corrected error
   * - 10
     - STORE_ERR
     - Global
     - A cycle in which a unit reports a word read with an uncorrectable error or a parity error

Store errors
~~~~~~~~~~~~

Every RAM store checks each word that it reads, with SECDED or with parity. The units report their checks to the register block in every cycle, in this order of priority: kao_post (0), kao_msg (1), kao_relay (2), kao_commit (3), kao_dma (4), then the kao_ingress of block ``b`` (5 + ``b``). Each failing word is counted once, in CNT_ECC_UNCORR when any of its segments is uncorrectable or fails parity, else in CNT_ECC_CORR. Corrected words are not written back, so a word that keeps its error counts again at every read.

ECC_LOG holds the first uncorrectable error since you last cleared it. While it holds none, it keeps the first corrected error instead, and a later uncorrectable error replaces that entry. A held uncorrectable error is never replaced, and a held corrected error is not replaced by another corrected one. When several units report in the same cycle, the uncorrectable error of the lowest-numbered unit is taken, or the corrected error of the lowest-numbered unit when none is uncorrectable. A write of 1 to VALID clears the log, and an error reported in the cycle of that write is logged after the clear. RUN and LOAD leave the log as it is. The counters, the log and IRQ_STATUS show a report two cycles after the unit presents it.

CTX is the context of the window that read the word (context 2``b`` is the X basis of block ``b`` and 2``b`` + 1 its Z basis). A read of a shared table that serves no window, and a store that has no context, give 0.

Stores kept in flops carry no check bits and are not protected: the window buffers and the patch words of kao_window, the base table, geometry and parameters of kao_csr, and the frame records and the output FIFOs of kao_commit.

STORE names the store and ADDR the word address within it. In a store built from several RAM instances (for example the 8 posterior banks) the instance number is placed in the upper bits of ADDR.

.. list-table::
   :header-rows: 1
   :widths: 8 18 20 54

   * - STORE
     - Name
     - Unit
     - Store
   * - 0
     - FIFO
     - kao_ingress
     - Detector FIFO
   * - 1
     - CANDIDATE
     - kao_relay
     - Candidate solution store. It is written by the passes and never read, so no report names it
   * - 2
     - BEST
     - kao_relay
     - Best solution store
   * - 3
     - PRIOR
     - kao_relay
     - Prior table
   * - 4
     - STRENGTH
     - kao_relay
     - Memory-strength table
   * - 5
     - OBS
     - kao_commit
     - Observable-mask table
   * - 6
     - POST
     - kao_post
     - Posterior banks
   * - 7
     - LINE_POST
     - kao_post
     - Line store of the old posteriors (P_old)
   * - 8
     - LINE_MSG
     - kao_post
     - Line store of the old messages
   * - 9
     - MSG
     - kao_msg
     - Message store
   * - 10
     - COND
     - kao_relay
     - Conditioning store
   * - 11
     - ESC_QUEUE
     - kao_dma
     - Escalation queue

Block states and commands
-------------------------

The decoder is IDLE after reset, and so is every block. Global CTRL.LOAD clears CFG_VALID, CFG_DONE and CFG_ERR, clears the escalation producer index and STATUS.DMA_ERR, enters LOADING and fetches the image. LOAD is taken only while every block is IDLE and the engine holds no work of an earlier run. The engine holds no work once every block is IDLE. The global state returns to IDLE when the image has been checked, with CFG_DONE and CFG_VALID set, or with CFG_ERR and its code. CFG_DONE and CFG_VALID rise only once every state that the decoder derives from the image's tables (for example the slot steering and the lane columns) has settled after the last table write, however short the time from that write to the end of the load (for example with the read data of the CRC word delayed or sped up by the interconnect), so a RUN accepted after CFG_DONE always decodes with the loaded tables.

Each block then starts and stops on its own. CTRL.RUN in the bank of block ``b``, with the block IDLE and CFG_VALID set, clears the block's FIFOs, windows, previous-round registers, frame record slots, frame FIFO, counters, STATUS.OVERFLOW and SEQ_ERR, and enters RUNNING. It clears nothing of another block. The clear and the entry into RUNNING take effect at the edge that ends the write, so the first RUNNING cycle can already take the round-0 beat. CTRL.STOP of a RUNNING block sets the last round of each of its bases that has none yet and enters DRAINING, both at the edge that ends the write. A beat accepted in the access phase of that write counts as received. DRAINING returns to IDLE, with the block's IRQ_STATUS.DRAINED, once every window of the block has committed, every beat of its frames has left its frame stream (including the TLAST beat) and no escalation record of the block is queued or being written. A RUN written in the first cycle after DRAINED therefore never cuts a window's frames. The global STATUS shows RUNNING while any block is RUNNING or DRAINING.

.. list-table:: Commands that meet another operation
   :header-rows: 1

   * - Case
     - Outcome
   * - LOAD while LOADING, while any block is RUNNING or DRAINING, or while the engine is busy
     - Ignored, global IRQ_STATUS.CMD_ERR set
   * - RUN of a block while LOADING, without CFG_VALID, or with the block RUNNING or DRAINING
     - Ignored, CMD_ERR set in the block's bank
   * - STOP of a block in IDLE or DRAINING
     - Ignored, no error
   * - RUN and STOP in one write to a bank
     - STOP is taken if it applies, else RUN. The other is ignored with CMD_ERR in the bank
   * - Writes to CFG_BASE or CFG_LEN during LOADING
     - Stored, used by the next LOAD. The fetch in progress keeps its values
   * - Writes to FIFO_WMARK, DEADLINE or a block's CTRL.NOSTALL during RUNNING
     - Take effect within 4 cycles. A window already decoding uses the new deadline from its next check
   * - CTRL.DEBUG of a block changed during RUNNING
     - Applies to windows of the block that end after the write. A window that has ended and waits at commit keeps the value it sampled. Deadlines follow the sample of the window ahead, so the write moves no deadline
   * - ESC_CONS written in the cycle in which ESC_PROD advances
     - Both take effect. The ring-full test in the next cycle sees both values
   * - Counter read in a cycle in which it counts
     - Returns the value before the increment
   * - Readout round and STOP in the same cycle
     - The readout round sets the last rounds, and STOP finds them set
   * - STOP after a round with ``last`` set, before the readout round
     - The other basis keeps the last round from the flag. STOP sets the last round of the memory basis to the last round received

Configuration image
-------------------

The image is a sequence of 64-bit little-endian words, 1,226 words (9,808 bytes) in all. Word ``n`` lies at CFG_BASE + 8n. After the header words come one section per basis (X first, then Z), and a CRC word.

.. list-table:: Header
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 31:0
     - Magic 0x4B414F49
   * - 0
     - 39:32
     - Version 2
   * - 1
     - 0
     - Memory basis (0 X, 1 Z)
   * - 1
     - 7:4
     - Leg limit, 1 to 8
   * - 1
     - 11:8
     - Solution count, 1 to 8
   * - 1
     - 12
     - Scaling mode (0 offset, 1 normalized)
   * - 1
     - 20:16
     - Scaling parameter: beta 0 to 7 in offset mode, k 8 to 16 in normalized mode
   * - 1
     - 24
     - Correlated mode (see Correlated mode in the decoding chapter)
   * - 1
     - 37:32
     - Iteration cap of phase 2, 1 to 63 when correlated mode is set
   * - 2
     - 6n+5:6n
     - Iteration cap of leg ``n`` (``n`` 0 to 7), 1 to 63 for every leg below the leg limit

Each basis section has 611 words. Its first word is word 3 for X and word 614 for Z.

.. list-table:: Basis section
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - +0
     - 6:0, 14:8, 22:16
     - Z, l, m (each 1 to 64, with l * m = Z)
   * - +0
     - 26:24, 30:28
     - Beats of block row 0 and of row 1, 0 to 4
   * - +0
     - 33:32
     - First-round row mask (bit ``i`` set: row ``i`` has detectors in round 0 of the memory basis)
   * - +0
     - 47:36
     - Final-round column mask (bit ``j`` set: column ``j`` exists in the last round)
   * - +1
     - 3j+2:3j
     - Bank of column ``j``, 0 to 7
   * - +2 to +33
     - 
     - Base table. Word ``+2 + (i * 4 + beat) * 4 + p / 2`` holds entry position ``p`` (0 to 7) of that beat of row ``i``, in bits 31:0 for even ``p`` and 63:32 for odd ``p``
   * - +34 to +225
     - 
     - Priors. Column ``j`` uses 16 words from ``+34 + 16j``. Words 0 to 7 hold the prior Lambda and words 8 to 15 the conditional prior Lambda1. Lane ``c`` is byte ``c mod 8`` of word ``c / 8`` (of ``8 + c / 8`` for Lambda1), low 6 bits. Lambda1 is loaded with the mode clear too, and then not used
   * - +226 to +417
     - 
     - Observable masks. Column ``j`` uses 16 words from ``+226 + 16j``. Lane ``c`` is bits ``16 (c mod 4) + 15`` to ``16 (c mod 4)`` of word ``c / 4``
   * - +418 to +609
     - 
     - Strength sets. Set ``s``, column ``j`` uses 4 words from ``+418 + 4 (12s + j)``. Lane ``c`` is the signed 4-bit value at bits ``4 (c mod 16) + 3`` to ``4 (c mod 16)`` of word ``c / 16``
   * - +610
     - 5j+3:5j, 5j+4
     - Partner table. Column ``j`` is paired with column ``[5j+3:5j]`` of the other basis when bit ``5j + 4`` is set. Used and checked only in correlated mode

A base entry (32 bits) has ``[0]`` valid, ``[1]`` offset ``o``, ``[7:4]`` column ``j``, ``[13:8]`` x exponent ``a`` and ``[21:16]`` y exponent ``b``. Entry positions within a beat are free. The loader places each valid entry in the slot of its bank, ``(bank_j - o) mod 8``. Other bits of every word are reserved, should be written as 0 and are ignored.

The last word (1,225) holds in bits 31:0 the CRC-32 of bytes 0 to 9,799 (the IEEE 802.3 polynomial, reflected, initial value and final XOR 0xFFFFFFFF, as zlib's ``crc32``).

Image checks
------------

The checker runs while the image streams in. The first error in stream order is reported, with its code and the index of the word that raised it. Within one word the lower entry position is checked first, and within one entry the checks go in the order of the table. A rejected image leaves CFG_VALID clear, so RUN is refused until a good image loads. Tables may have been partly overwritten, which is harmless because nothing runs without CFG_VALID.

.. list-table::
   :header-rows: 1
   :widths: 8 16 76

   * - Code
     - Name
     - Condition
   * - 1
     - LENGTH
     - CFG_LEN is not 9,808 or CFG_BASE is not 8-byte aligned (found at LOAD, nothing is fetched, index 0)
   * - 2
     - MAGIC
     - Word 0 has a wrong magic or version
   * - 3
     - PARAM
     - A field of word 1 out of range, or the cap of a leg below the leg limit is 0, or (correlated mode set) the phase-2 cap is 0 or the caps of the legs below the leg limit and the phase-2 cap add up to more than 511. A phase-2 cap of 0 is reported at word 1 and the sum at word 2
   * - 4
     - SIZE
     - Z, l or m is 0 or above 64, l * m differs from Z, or a row has more than 4 beats
   * - 5
     - COLUMN
     - A valid entry has column 12 or above
   * - 6
     - SHIFT
     - A valid entry has ``a >= l`` or ``b >= m``
   * - 7
     - DEGREE
     - A valid entry lies in a beat at or above its row's beat count
   * - 8
     - CONFLICT
     - A valid entry falls on a slot already taken in its beat (two entries of a beat map to one bank)
   * - 9
     - DUPLICATE
     - A valid entry repeats the offset, column and both exponents of an earlier entry of its row
   * - 10
     - PLACEMENT
     - A valid entry repeats the offset and column of an earlier entry of its row, and the previous beat of its row does not hold the same offset and column in that slot (an empty slot counts as different). Repeats of a column must lie in consecutive beats
   * - 11
     - ENTRIES
     - A basis has more than 48 valid entries
   * - 12
     - CRC
     - The CRC word does not match
   * - 13
     - BUS
     - A read response was SLVERR or DECERR (index of the word that carried it). A word with an SLVERR or DECERR response is reported as BUS, whatever its data
   * - 14
     - PARTNER
     - Correlated mode set, and a paired column of a partner table names a column of 12 or above (index of the partner word)
   * - 15
     - PAIRING
     - Correlated mode set, and the pairs are not mutual: X column ``j`` is paired with Z column ``p`` and Z column ``p`` is not paired with ``j``, or the reverse (index of the Z partner word, after the PARTNER check of both words)
   * - 16
     - GEOMETRY
     - Correlated mode set, and the Z section's Z, l or m differs from the X section's (index of the Z section's first word, after its SIZE check)

The checker marks each entry that is followed in the next beat of its row by the same offset and column with ``merge_next``, which the datapath uses to add the two occurrences before a single write.

Escalation ring
---------------

When an unconverged window commits and ESC_RING_SIZE is not 0, its record enters the escalation queue. The queue holds 4 × ``Blocks`` whole records (two per basis of every block) of any mix of blocks and bases, and the records of every block share the ring. Two per basis cover the last two windows of every basis, which are timed from the same last round and can commit unconverged within a few hundred cycles of each other. Records are written to the ring in the order in which they entered the queue, so the records of each context reach the ring in commit order.

A record is written to slot ESC_PROD + ``k`` (wrapping at ESC_RING_SIZE), at ESC_RING_BASE + 256 × slot, where ``k`` is the number of earlier records whose writes have not been answered yet. ESC_PROD advances by one, wrapping at ESC_RING_SIZE, at each OKAY write response, in order. Every slot from ESC_CONS to the one before ESC_PROD therefore holds a complete record when you read ESC_PROD.

The ring is full when advancing ESC_PROD would make it equal to ESC_CONS, so it holds at most ESC_RING_SIZE - 1 records. Every queued record counts against it, whether it is waiting or in flight. A record is dropped only when the queue or the ring is full at its arrival. It is then counted in CNT_ESC_DROPS of its block and raises that block's IRQ_STATUS.ESC_DROP. A record that meets an uncorrectable error in the queue is written but not published. ESC_PROD does not advance for it, the next record is written to the same slot, and it counts as a drop of its block.

.. list-table:: Record (17 words of 64 bits)
   :header-rows: 1

   * - Word
     - Content
   * - 0
     - ``[13:0]`` window index, ``[29:14]`` first round, ``[33:30]`` rounds held, ``[37:34]`` legs, ``[46:38]`` iterations, ``[47]`` basis, ``[54:48]`` flags as in the status beat bits 25 to 31, with both cut flags of a window that both cuts ended, ``[55]`` STORE_ERR as in status beat bit 11, ``[56]`` CORRELATED as in status beat bit 10, ``[58:57]`` block index, ``[63:59]`` zero
   * - 1 + 2q, 2 + 2q
     - Detectors of window round ``q`` (0 to 7) as the window decoded them, after the boundary patch and the residual forward, row 0 then row 1. Rounds beyond the last round are 0

Firmware sequence
-----------------

1. With every block IDLE, write CFG_BASE and CFG_LEN, set the global CTRL.LOAD, and wait for CFG_STATUS.CFG_DONE or CFG_ERR (or the interrupt).
2. Program ESC_RING_BASE, ESC_RING_SIZE, ESC_CONS (0 after a LOAD), FIFO_WMARK and DEADLINE.
3. Set CTRL.RUN in the bank of a block, then start that block's syndrome stream with round 0. Other blocks can start and stop at any time.
4. Set CTRL.STOP in the block's bank when its experiment ends (after the readout round, or instead of it), wait for the block's IRQ_STATUS.DRAINED, and read the block's counters.

To read the store errors, at any time and in any state:

1. Write 1 to IRQ_STATUS.ECC_CORR and STORE_ERR.
2. Read ECC_LOG. If VALID is set, record UNCORR, STORE and ADDR, then write 1 to VALID to clear the log.
3. Read CNT_ECC_CORR and CNT_ECC_UNCORR. They are cleared only by reset.

An error that arrives between steps 2 and 3 is counted and sets its interrupt bit again. An uncorrectable error that replaces a held corrected entry after the read is cleared with it, but it still appears in CNT_ECC_UNCORR and in IRQ_STATUS.STORE_ERR.

Errors
------

.. list-table::
   :header-rows: 1

   * - Condition
     - Behavior
   * - FIFO full
     - TREADY low in RUNNING. While a beat waits: CNT_BACKPRESSURE, STATUS.BACKPRESSURE one cycle later, IRQ_STATUS.BACKPRESSURE when STATUS.BACKPRESSURE rises
   * - FIFO full in no-stall mode
     - Beat dropped, STATUS.OVERFLOW, interrupt, ingress halted until STOP
   * - Sequence error
     - Beat dropped, STATUS.SEQ_ERR, interrupt, ingress halted until STOP
   * - Faulty image or read error response
     - CFG_ERR with its code and word index, image rejected whole
   * - RUN without a valid image, LOAD while a block runs or the engine is busy
     - Command ignored, CMD_ERR in the block's IRQ_STATUS for RUN and in the global IRQ_STATUS for LOAD
   * - Ring full, or the escalation queue full
     - Record dropped, CNT_ESC_DROPS and IRQ_STATUS.ESC_DROP of the record's block
   * - Write error response
     - STATUS.DMA_ERR (sticky until LOAD), IRQ_STATUS.DMA_ERR
   * - Single-bit error in a protected store
     - Corrected on read, CNT_ECC_CORR, error log while no uncorrectable error is held, IRQ_STATUS.ECC_CORR. Frames are unchanged
   * - Uncorrectable or parity error in a read that feeds a window
     - The window is flagged STORE_ERR and unconverged, commits its decision as read, forwards its residual unless it is final, and is escalated when the ring is enabled. CNT_ECC_UNCORR, error log, IRQ_STATUS.STORE_ERR. Decoding goes on
   * - Uncorrectable or parity error while loading or idle, or in a read that feeds no window
     - CNT_ECC_UNCORR, error log, IRQ_STATUS.STORE_ERR. No window is flagged

Reset
-----

``rst_ni`` resets every control register of the block, the state machines, the FIFO pointers, the window state and the configuration (CFG_VALID is clear after reset, so an image must be loaded again). RAM contents are not reset and are never read before they are written. While ``rst_ni`` is low, and in the three cycles of the reset synchronizer after it rises, ``syn_tready_o`` is low, ``frm_tvalid_o`` is low, every AXI valid and ready output is low, ``pready_o`` is low and ``irq_o`` is low. The fourth rising edge of ``clk_i`` after ``rst_ni`` rises is the first at which any port accepts a transfer. These handshake outputs are gated by a port enable that the reset synchronizer keeps in a flop of its own. That flop sets when the second stage is high and clears only in reset, so the ports release on the same edge as the internal reset and the first stage drives a single flop. In scan mode (``test_en_i`` high) the port enable, like the internal reset, follows ``rst_ni`` directly. APB is the only port that can then do something, because the stream waits for RUN and AXI waits for LOAD. An AXI transaction in flight when reset is asserted is abandoned, so the host memory model must be reset with the block.
