lrp_out
=======

``lrp_out`` turns point items into records on the AXI4-Stream port, ends each frame with its
trailer, and writes the histogram dump and the point table through the AXI4 write master. A dump
frame is written raw or packed, as the histogram stream's table says. The unit reports a frame
complete once the trailer has left and every write of the frame is answered.

Structure
---------

.. list-table::
   :header-rows: 1

   * - module
     - role
   * - ``lrp_out_stream``
     - point records, trailer, frame completion, two-entry output queue
   * - ``lrp_out_slots``
     - the 256 point slots of a frame, all ones where no echo arrived
   * - ``lrp_out_compress``
     - the dump packer: raw words through, or packed beats (see its own unit note)
   * - ``lrp_out_dma``
     - two stream paths, the shared AXI master and per-frame write accounting
   * - ``lrp_out_path``
     - one stream: table, modifier sequencer, address generator, beat assembly, burst former
   * - ``lrp_out_table``
     - inactive and active stream table, descriptor receive and load check
   * - ``lrp_out_modseq``
     - each dimension's parameters after its next modifier applications, prepared ahead
   * - ``lrp_out_agu``
     - the address loop, one iteration per cycle, a three-stage address adder and the
       iteration queue with a registered head
   * - ``lrp_out_pack``
     - element store, beat assembly with byte strobes, joining of iterations that continue one
       another, and a two-register beat output
   * - ``lrp_out_wide``
     - the histogram stream's queue of packed beats and the tokens that let the address
       generator take them
   * - ``lrp_out_burst``
     - burst forming, beat buffer (``lrp_ram_1r1w``, 32 x 144 bits) and burst queue
   * - ``lrp_out_axi``
     - address issue with a skid register, write data, responses, error capture and pass abort

Point stream
------------

Echo items become records in arrival order. A channel end produces no record. A frame end
moves the frame into a waiting trailer, and the trailer is sent once every burst of the frame
on both streams has its response. This keeps the trailer's DMA error flag final. While a
trailer waits, the unit takes no further point items, so the next frame's records never pass
it. ``frame_done_o`` pulses in the cycle after the trailer is accepted. Both buffers' trailers
can wait in the output queue while the sink stalls, so frame done can be high in two
consecutive cycles, once for each buffer. Its consumers all act per buffer. An assertion checks
that a buffer's frame done follows a trailer of that buffer, and that a buffer never has a second
trailer queued before its frame done.

The trailer's dropped, saturated, ingress error and UE bits (49, 50, 51 and 56) come from
``frame_flags_i`` of the frame's buffer, which the register file keeps per frame. Bit 56 is set
when an uncorrectable error hit the frame's histogram. A flagged channel reaches the unit as a
channel end without echoes, so the point count, the records and the point table need nothing
of their own for it.

When the frame's point stream is enabled, every item also drives the slot generator. Slots up
to an echo's own slot (``channel * 4 + echo``) are filled with all ones first, a channel end
fills its channel, and a frame end fills the rest of the 256 slots. The generator emits one
slot per cycle and takes the next item in the cycle it finishes.

DMA streams
-----------

The histogram stream takes the dump words of frames whose snapshot has both ``dump`` and
``dma_hist`` set. Words of any other frame are taken at once and dropped. The dump words pass
through the packer (``lrp_out_compress``) before they reach the stream. The point stream takes
the slots of frames whose snapshot has ``dma_points`` set.

A pass starts in the cycle the frame's first input is accepted at the unit: the first dump
word at the packer's input for the histogram stream, the first point item for the point stream.
The base address is sampled in that cycle.

The packer must know a frame's format at its first word, so the histogram stream's pass start
sits at the packer's input. A dump frame's first word is taken only while the packer's
``idle_o`` is high, that is once every element of the previous dump frame has left it. In the
start cycle the waiting table, FORMAT included, becomes active, and the packer takes the format
that the table will have (``start_format_o`` of the table). A frame is therefore never part raw
and part packed, and it is laid out by the table whose format it was packed in. The first word
waits only when the tail of the previous frame is still in the packer, which is a few cycles at
most. Later words of a frame are taken whenever the packer is ready.

Stream tables
~~~~~~~~~~~~~

Descriptor beats are written straight into the stream's inactive table. The check runs in the
cycle after the last beat, and ``load_result_valid_o`` follows one cycle later. We decided:

- An accepted load is used by the first pass that starts in the cycle of its
  ``load_result_valid_o`` or later.
- The first beat of a new load cancels an accepted load that has not become active, because it
  overwrites that table. A beat in the same cycle as a pass start cancels first. A refused load
  therefore leaves only the active table.
- Once a pass start has claimed the waiting table, ``desc_ready_o`` stays low until the table
  is copied, which is at most a few cycles.
- The reasons are checked in the order NUM_DIMS, inner stride, inner size, modifier targets,
  packed alignment, and the first failing one is reported. NUM_MODS above 4 is reported as a modifier target
  fault. The inner checks look at dimension 0 only when NUM_DIMS is valid.
- Dimensions at or above NUM_DIMS hold offset 0, stride 0 and size 1.
- A size of 0 and a modifier count of 0 both act as 65,536.
- Until the first accepted load, a stream runs one dimension of stride 1 and size 65,536, so it
  writes its frame contiguously from its base, and the histogram stream writes RAW.

Activation resets every modifier to its loaded value and count.

FORMAT is taken from the last descriptor beat of a histogram load and moves with the table. The
point stream's table is always RAW. A PACKED load is refused for alignment (reason 5) when
dimension 0's size, the offset of one of the first NUM_DIMS dimensions, the stride of one of
dimensions 1 to NUM_DIMS-1, or the displacement of an offset or stride modifier among the first
NUM_MODS is not a multiple of 8 elements. Like the inner stride, these are flagged per
descriptor beat in registers, and the check in the cycle after the last beat only masks the
flags by NUM_DIMS, NUM_MODS and FORMAT.

Address generation
~~~~~~~~~~~~~~~~~~

The loop keeps, per dimension, the term ``offset + index * stride`` and the remaining count of
the current run, and adds one stride or reloads one prepared offset per cycle. The address
``base + esize * sum of terms`` is formed by a three-stage adder behind the loop. With stride 1
in dimension 0, an iteration covers the elements of the row that share one 16-byte line. The
lane is the low bits of the term sum, so the loop never waits for the full address.

What an iteration does (its lane and count, the dimensions that wrap and reload, and whether
the pass ends) is worked out one cycle ahead from the loop state that the previous iteration
leaves behind, and held in registers. Every select of the loop therefore depends on these
registers and on the fire condition alone, and a rollover costs no cycle. Rows shorter than a
line are compared in their low bits only.

Modifiers are applied by ``lrp_out_modseq``. Per dimension it keeps a five-entry queue of
the offset, stride and size that follow the next applications. Each entry comes from the
modifiers' running displacements through a three-stage adder tree. Each modifier's signed
increment is registered from the active table, so a running displacement is a plain add of two
local registers. Which displacements enter which sum (target, parameter and valid bit) is
registered from the table in the same way, so the first stage of the tree adds two masked
registers and decodes nothing. The increments and selects take one cycle to follow a new table,
so no modifier steps in the cycle after a table swap, and the first queue entry of such a pass
comes one cycle later. The displacements are zero in that cycle, so the stale selects add
nothing. A rollover takes the head of its dimension's queue in the same cycle, so back-to-back
rollovers of one dimension run at one iteration per cycle. ``AGE_HIGHER`` counts cycles in which
the loop had room but an empty queue held it. The tests read it back as zero, including a pattern
whose two inner dimensions wrap on every iteration.

We apply a modifier each time its dimension wraps. The outermost dimension's modifiers are
applied exactly once per pass: when the pattern ends, or at the frame's end if the pattern is
longer. A pattern shorter than the frame ends its pass, and the packer drops the rest of the
frame's elements.

In a packed pass the generator takes an iteration only for a packed beat that has already
arrived, so it always knows whether the beat is the frame's trailer. Each arriving beat puts a
token into ``lrp_out_wide``, next to the beat itself, and each iteration takes one. The token
count is a register, so the loop's fire condition stays on registers. A packed frame's length is
known only at its trailer, so the element count of the frame plays no part in a packed pass.
The trailer's token ends the pass as a frame end does, and the outer dimension takes its next
parameters. A pattern that wraps its outer dimension on the trailer's iteration is complete.

Beat assembly
~~~~~~~~~~~~~

Behind the address adder the generator compares each iteration with the one before it. An
iteration that starts in the same line at the lane right after the previous one, within the
same pass, is marked as joining. The mark travels with the iteration through the queue, so the
packer needs no address compare of its own.

The packer keeps one open beat. A joining iteration fills the next lanes of the open beat. Any
other iteration first moves the open beat out and then opens a new one. A full beat and the
last beat of a pass move without waiting for the next iteration. Rows that meet inside a line
therefore leave as full beats, and a dump of rows off the line grid forms bursts of up to 16
beats.

The moved beat goes to an output register, and a second register takes the next beat while
the burst stage refuses the first. The packer decides from its own registers whether it can
move a beat, so the burst stage's ready only loads these two registers. The queue's head is a
register too, so the element shift starts its cycle without the queue's read multiplexer.

Every element shift, insert and lane select uses constant indices, and the flop queues pick
entries by comparing the pointer with each constant index. No read can pass the end of its
array, whatever the pointer holds. The number of elements that leave the store in a cycle is
also kept one-hot, and an insert position is found by matching that count and the held count
against constants, so no subtract stands in front of the element selects.

Packed beats
~~~~~~~~~~~~

A packed beat holds 8 elements, and the alignment check puts them in one line, so a packed beat
is exactly one iteration at lane 0 with every strobe set. It is never joined to another, and
``AGE_HIGHER`` stays zero. The iteration's element count is queued as zero, so the element
store is not touched, and the open beat is loaded whole from the head of the beat queue. RAW
frames take the element store as before and give the release 1.3 image bit for bit.

A pattern longer than the packed frame ends its pass with the trailer beat, the remaining
addresses are skipped, and the next pass starts with the modifiers advanced once. A pattern
shorter than the frame cuts it. The cutting iteration ends the pass, and then:

- ``lrp_out_wide`` skips the frame's remaining tokens up to the trailer's, so the next pass
  starts on its own beats;
- the beat assembly drops the frame's remaining beats, trailer included, one per cycle, so the
  packer is never held;
- the frame is marked cut for its buffer.

The packed beat queue holds 8 beats. A beat stays in it for six cycles from its arrival to its
iteration at the head of the iteration queue, so by that count the stream takes one packed beat
per cycle while its pass runs and the burst stage takes them. At a pass start the beats wait in
the queue until the generator has taken its table and loaded its loop, a few cycles, and the
packer's own beat queue covers that wait. The packer gives about one beat every two cycles at
most, so the unit tests do not offer beats back to back for long. In ``out_packed_throughput``
and ``out_packed_cut`` the queue held at most 5 beats and never refused one. A SLVERR or DECERR
in a packed pass aborts the rest of the pass as in a raw pass.

Bursts and responses
~~~~~~~~~~~~~~~~~~~~

A burst is closed when the next beat does not continue it, when it reaches 16 beats or a 4 KB
boundary, or when its pass ends. A closed burst goes to the stream's burst queue. Bursts are
issued in queue order with round-robin between the streams.

The arbiter keeps a pointer to the stream it prefers. After reset it prefers the histogram
stream, and after every burst it issues or retires it prefers the other stream. A stream that
offers a burst alone is served whatever the pointer holds. When both streams offer their first
bursts after reset in the same cycle, the histogram burst is therefore issued first, and as long
as both keep offering, their bursts alternate.

The arbiter decides from registered state only. An issued burst enters the address register, or
a skid register behind it while the address waits for ``m_axi_awready_i``, and no burst is
issued while the skid register is full. The address ready therefore drives only these two
registers and never reaches the queues in the cycle it arrives. A slave that is always ready
still takes one address per cycle, and the address leaves in the cycle after the issue, as
before the skid register was added.

The write data for a burst may start as soon as the burst is issued, so it can lead its address
by up to two bursts. The response tracker holds each issued burst from its issue to its
response, including the two that may wait for the address ready, so at most eight bursts are
outstanding at the slave.

On SLVERR or DECERR the unit:

- pulses ``dma_error_o`` for every such response, and ``lrp_regs`` keeps the first;
- marks the stream's pass on that buffer aborted, until the frame completes;
- retires queued bursts of the aborted pass without issuing them, and drops later beats of the
  pass as they arrive, without waiting for buffer space;
- keeps the address generator and packer running, so the modifier state ends as after a
  complete pass;
- sets the frame's DMA error flag for its trailer and ``frame_done_o``.

Frame completion
----------------

``frame_done_o`` carries the dump results of the frame. The fields are zero for a frame that
the histogram stream did not write.

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``dump_written``
     - the frame's snapshot has ``dump`` and ``dma_hist``
   * - ``dump_format``
     - the FORMAT the frame took at its pass start
   * - ``dump_cut``
     - a packed frame whose pattern ended before its trailer
   * - ``dump_length``
     - 8,192 beats for RAW, the length from the trailer beat (bits 63:48) for PACKED, also
       when cut

The cut is also bit 55 (DUMP_CUT) of the trailer record. Because a cut pass can finish while the
frame's trailer beat is still in the packer, a packed frame completes only once its trailer beat
has left the packer. RAW frames complete exactly as before.

Throughput
----------

Dump frames of 16,384 readout beats, offered every cycle with the AXI slave always ready and
responses up to 60 cycles late, took these numbers of cycles (``make test``). The tests allow
64 cycles above 16,384 for pipeline fill.

.. list-table::
   :header-rows: 1

   * - rows
     - test
     - cycles per frame
   * - 1,024 elements on the line grid
     - ``out_throughput``
     - 16,389 to 16,396
   * - 8 elements from lane 4, meeting end to start
     - ``out_throughput_short_rows``
     - 16,389 to 16,396
   * - 13 elements from lane 5, groups of 16 rows with gaps of 3 elements
     - ``out_odd_rows``
     - 16,390 to 16,397

Packed frames at every group width 16 (8,389 beats) took 16,384 to 16,398 cycles in
``out_packed_throughput`` and in ``out_packed_cut``, whose pattern cuts the frame after 2,048
beats. The packer and the packed beat path therefore do not hold the readout while the slave
takes a beat per cycle.

Before beats were joined, the eight-element rows took about 53,000 cycles, because every row
needed two beats and usually two bursts. Rows that do not meet in consecutive lines still end a
burst each, and the rate then depends on the response latency (see the interface
specification, Beats and bursts).

Synthesis
---------

The unit alone was synthesized for the ASAP7 slow corner at 333.33 MHz with the block's
constraints, before placement and with ideal clocks (``make synth SYNTH_TOP=lrp_out``). The
unbuffered figure is the worst slack as the netlist stands, and the estimate adds wires, clock
tree and port buffers. Our margin is 150 ps, 5% of the period, on both.

.. list-table::
   :header-rows: 1

   * - design
     - cells
     - registers
     - worst slack, unbuffered
     - worst slack, estimate
   * - before beat joining
     - 48,198
     - 12,584
     - +175 ps
     - +60 ps (iteration queue to element store)
   * - beat joining, registered queue head, two-register beat output, late store select and
       the address loop's decisions prepared ahead
     - 51,703
     - 13,569
     - +388 ps (write address ready to response tracker)
     - +449 ps (modifier displacements)
   * - release 1.0
     - 52,185
     - 13,827
     - +460 ps (active table to modifier pair sums)
     - +407 ps (active table to modifier pair sums)
   * - modifier selects registered, packer removal count one-hot
     - 52,863
     - 13,923
     - +448 ps (address loop)
     - +475 ps (write address ready to burst count)
   * - the same RTL, synthesized again with a later package
     - 52,733
     - 13,923
     - +523 ps (write address ready to response tracker)
     - +584 ps (modifier displacements)
   * - address issue from registered state, with the skid register
     - 52,804
     - 13,956
     - +591 ps (histogram dump input to packer element store)
     - +399 ps (packer count to element store)
   * - packed dumps: dump packer, packed beat queue and tokens, FORMAT and alignment check
     - 66,382
     - 17,479
     - +473 ps (active table to modifier queue)
     - +539 ps (modifier displacements)

The packer and the packed beat queue account for most of the cells added with packed dumps.
Their paths, and the new parts of the table, the address generator, the beat assembly and the
output queue, kept at least +699 ps by ideal clocks in that run (the output queue, wider by the
dump fields, at +699 ps, the element store at +765 ps, the packed beat queue at +1,052 ps). The
worst paths stayed in the modifier sequencer.

The beat buffers are six 128 x 64 register files in every row. In a synthesis of the whole block
(``make synth``) with the unit as released, its worst paths by ideal clocks were the modifier pair
sums (active table, select decode and a 32-bit ripple add), at +105 ps, with three endpoints under
the margin. With the selects registered, those paths rose to +462 ps, but the same flow then
gave the packer's element store +21 ps, with 27 endpoints under the margin. With the one-hot
removal count the unit's worst path in the whole block was +207 ps (write address ready to burst
count), and no endpoint of the unit was under the margin. The whole block's synthesis trades
slack for area wherever a path meets the clock, so a path of an unchanged unit can move by
100 ps or more between runs.

Later whole-block runs put the write address ready at +57 to +175 ps, with up to 120 endpoints
of the unit under the margin. The ready went through the arbitration into the response
tracker's storage, the job queue and the burst queues. Since bursts are issued from registered
state, the ready reaches only the 34 bits of the address and skid registers. We read the paths
from that port in a report added to the same synthesis runs:

.. list-table::
   :header-rows: 1

   * - run
     - unit's worst slack
     - worst slack from ``m_axi_awready_i``
   * - unit alone (``make synth SYNTH_TOP=lrp_out``), before the skid register
     - +523 ps
     - +523 ps (response tracker)
   * - unit alone, with the skid register, three runs
     - +591 ps
     - +1,391 ps (address register)
   * - whole block (``make synth``), with the skid register
     - +459 ps (modifier pair sums)
     - +1,517 ps (address register)

A second whole-block run with the skid register, without the port report, gave the unit +357 ps
(address loop) and no endpoint under the margin.

Verification
------------

``dv/unit/out/tb_lrp_out.sv`` holds a model of the stream tables written from the interface
specification, and a reference of the packed image written field by field from the format. It walks each pass index by index, computes every effective parameter as the
loaded value plus the application count times the displacement, and forms beats and greedy
bursts from the element sequence. A beat takes elements while each lands right after the
previous one in the same line, and the model counts iterations apart from beats. The AXI memory model checks held payloads, AWSIZE, AWBURST,
AWLEN, WLAST position, 4 KB boundaries, at most eight outstanding bursts, and every beat's data
and strobes against the model. It answers after random delays and injects one SLVERR or DECERR
where a test asks. After an error response the model expects the rest of the aborted pass in
order, with at most one burst whose address rises after the response, and any other burst of the
stream ends the aborted pass. Records, trailers and ``frame_done_o`` are compared field by field.
In ``error_stall`` the model also holds the address ready low from a failing burst's address and
holds that burst's response until the test lets it go.

.. list-table::
   :header-rows: 1

   * - test
     - case
   * - ``rotation``
     - four-slot rotation over six dump frames, slot contents checked
   * - ``short_long``
     - histogram pattern shorter than the frame with rows off the line grid, point pattern
       longer than the frame with a modifier on its outer dimension
   * - ``load_race``
     - loads whose result lands around a pass start, one or two loads back to back; both
       outcomes and a cancel in the start cycle must occur
   * - ``refused``
     - histogram loads refused for stride 2, rows of 6, 4 and 3 elements, target 0 and five
       dimensions with the old rotation kept; a dimension 0 of 65,536 elements accepted and
       written
   * - ``slverr``
     - SLVERR in the middle of a dump, later frames checked in their slots
   * - ``decerr_points``
     - DECERR on the point stream
   * - ``decerr_overlap``
     - DECERR on the point stream where each pass starts 40 rows above the one before, so the
       next pass writes lines that the aborted pass would have reached later; the next frame's
       first row is checked in memory
   * - ``error_stall``
     - fourteen frames, each failing one line in the middle of one stream's pass, the two streams
       in turn, SLVERR and DECERR. The address ready is held low from the failing burst's
       address for 200 cycles, so the unit holds at least four bursts of the pass that it has not
       issued, and then the response and the ready are let go from 3 cycles apart in one order
       to 3 in the other. Every clean pass is checked in its slot at its frame done
   * - ``empty``
     - frames without points, streams disabled
   * - ``trailer_pair``
     - the sink holds the stream until the trailers of two empty frames wait, then takes them in
       consecutive cycles; frame done must come in two consecutive cycles while the third
       frame waits
   * - ``age``
     - point pattern whose two inner dimensions wrap on every iteration, AGE counters
   * - ``random``
     - random tables, loads, enables and backpressure, one random failing line, and at least
       one burst held in the address skid register
   * - ``reset``
     - reset in the middle of a dump, then three frames from the default tables
   * - ``throughput``
     - dump rate with aligned rows
   * - ``throughput_short_rows``
     - dump rate with eight-element rows off the line grid
   * - ``odd_rows``
     - dump rate and memory image with 13-element rows from an odd offset and gaps between
       groups of rows
   * - ``slow_writes``
     - write ready on 30% of cycles and a pattern shorter than the frame, so the burst stage
       refuses beats; the held beats and every slot's contents are checked
   * - ``reset_order``
     - first bursts of both streams offered in one cycle after reset, address ready held low
       until both burst queues are full; the histogram address must come first and the first
       20 addresses must alternate between the streams
   * - ``packed_rotation``
     - rotation of dimension 0 {0, 1, 1,024}, dimension 1 {0, 1,024, 66} and a modifier
       {dimension 1, offset, add, 67,584, count 4} over six packed frames, later frames shorter,
       slot images checked
   * - ``packed_patterns``
     - four and three dimensions with modifiers on every parameter, then random aligned packed
       and random raw loads, with cut and long frames
   * - ``packed_cut``
     - 2,048-beat slots against full-width frames, dump rate, cut flags and slot images, with
       point items that do not wait for the dump, so a frame's trailer is ready long before its
       dump's trailer beat has left the packer
   * - ``packed_long``
     - 25,600-beat slots against frames of a few hundred beats, next frames in their slots
   * - ``packed_refusals``
     - each kind of alignment refusal, a size displacement and a raw load off the beat grid
       accepted, a modifier target fault reported before alignment
   * - ``packed_load_sweep``
     - raw and packed loads whose results land in every cycle from 20 before to 20 after a
       dump frame's first word
   * - ``packed_slverr``
     - SLVERR in the middle of a packed dump, later frames checked in their slots
   * - ``packed_backpressure``
     - write ready on a quarter of cycles, address and stream ready on 30%
   * - ``packed_throughput``
     - dump rate of full-width packed frames with the slave always ready
   * - ``packed_reset``
     - reset in the middle of a packed dump, then three packed frames from a new load

With ``+ue_pct`` the testbench sets ``frame_flags_t.ue`` on that share of the frames, gives about
a quarter of their channels no echoes and a channel end with ``ue`` set, and expects bit 56 in
each such trailer. Every other test keeps ``ue`` clear and expects the bit clear.
``out_ue_rotation``, ``out_ue_random`` and ``out_ue_packed_rotation`` run the ``rotation``,
``random`` and ``packed_rotation`` cases with it. A copy of ``lrp_out_stream`` that left bit 56
clear failed ``out_ue_rotation`` with 3 errors in 89,913 checks, one for each flagged frame (a
deliberate test bug, applied to a copy only).

We ran the error tests against copies of ``lrp_out_axi`` whose arbiter saw a pass's abort 1, 3
or 4,095 cycles late, so that it kept issuing the aborted pass's bursts after the response. These
are deliberate test bugs, applied to copies outside the repository only. ``error_stall`` failed
on every copy at its first failing line (frame 0, histogram stream, first address after the stall
taken 3 cycles before the response), where a second burst of the aborted pass raised its address
after the response. ``slverr`` and ``packed_slverr`` caught only the two longer delays, by a burst
shorter than expected, and ``decerr_points`` and ``decerr_overlap`` caught none of them.

A delay shows only where the address ready returns soon enough after the response. We ran the
copies again with one lead for every failing line, and then with only the point stream's lines
failing. On both streams the 1-cycle delay was caught where the first address after the stall
was taken 3 cycles before to 0 cycles after the response, and the 3-cycle delay from 3 before to
2 after. The later leads of ``error_stall`` alone would miss a 1-cycle delay.

.. list-table::
   :header-rows: 1

   * - deliberate test bug
     - failed
     - passed
   * - abort seen 1 cycle late
     - ``error_stall``
     - ``slverr``, ``packed_slverr``, ``decerr_points``, ``decerr_overlap``
   * - abort seen 3 cycles late
     - ``error_stall``, ``slverr``, ``packed_slverr``
     - ``decerr_points``, ``decerr_overlap``
   * - abort seen 4,095 cycles late
     - ``error_stall``, ``slverr``, ``packed_slverr``
     - ``decerr_points``, ``decerr_overlap``

The two streams reach their burst queues through different front ends, so ``reset_order``
searches for the start times. It starts the point items from 40 cycles behind to 40 cycles
ahead of the dump, each try from reset, and keeps the first try in which the arbiter's burst
inputs rise together. The test fails when no try brings them together.

The load sweep places each load by the latency it measured on earlier frames. A load that
lands after its frame's start is still waiting at the next start, which claims it and holds the
descriptor port for a few cycles, so positive and negative offsets alternate. The test fails
when an offset is missing. Every frame's completion fields and trailer are compared with the
model, which decides each frame's format and cut from the table active at its pass start.

Every test ends by checking that each expected burst was written or belonged to an aborted
pass, that the memory is idle, that ``AGE_LOWER`` equals the model's iteration count and that
``AGE_HIGHER`` is zero.

The coverage script of ``make coverage``, run on the out tests alone, reached every line and
branch of the ``lrp_out`` files apart from the three arms of ``lrp_out_agu`` and
``lrp_out_modseq`` that ``dv/coverage_exclusions.txt`` lists. ``slow_writes`` is the test that fills the packer's
second register, and it checks by itself that this happened.

``formal/dma`` checks the burst formers and the AXI master together in a small instance, with
error responses and stalls on every channel. One of its covers issues a burst into the skid
register while the address waits. A second job there checks that every iteration of the
histogram stream's address generator follows the table, format and base that its pass took at
its start. The proofs and their simulations are described in the verification notes, section
Proofs.
