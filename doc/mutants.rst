Mutation testing
================

The rows of ``dv/mutants/mutants.csv`` are deliberate test bugs. Each is a one-line RTL
fault, given as the old and the new text of one line, that is applied to a copy of the
tree and never to the product. The copy is built as the large build and then run against
the tests named in the row, the fastest first. A fault is killed when one of those tests
fails, its cycle watchdog included. A fault that does not build, whose line no longer holds
the old text, or that a build error or a wall-clock time-out would stop, measures nothing
and is never counted as killed.

.. list-table::
   :header-rows: 1

   * - Column
     - Content
   * - ``id``
     - row name, in the order of drawing
   * - ``unit``
     - group of RTL files that the row was drawn for
   * - ``kind``
     - ``control`` or ``datapath``
   * - ``file``, ``line``
     - the line as drawn; a line that has moved is found by its text when that text is
       unique in the file
   * - ``old``, ``new``
     - the line's text without indentation, before and after the fault
   * - ``test``
     - the tests that run the line, fastest first

Drawing
-------

``dv/mutants/draw.py`` draws lines with ``shuf`` from a random source fixed by a seed, and
each drawn line takes the first operator of a fixed list that applies to it (``==`` and
``!=`` swapped, ``&&`` and ``||`` swapped, a comparison made inclusive, a constant bit
inverted, an arithmetic shift made logical, an add made a subtract and the reverse, a
fill of zeros made ones, a negation removed). Later draws only add rows, and a line that a
row already holds is not drawn again.

A line is drawn from design logic only. The script leaves out comments and declarations,
the asynchronous reset branch, generate conditions, assertion macros and their continuation
lines, ``assert``, ``assume`` and ``cover`` statements, properties and sequences, lines
inside an ```ifndef SYNTHESIS`` block, and a default in an ``always_comb`` block that a
later line of the same block assigns again. The lines that remain are the unit's lines of
logic. Each unit takes a share of the rows in proportion to its lines of logic, by largest
remainder, and half of every share is control and half datapath. A line counts as control
when it holds a condition, a comparison, a logical operator or a flag name.

.. list-table:: Draws
   :header-rows: 1

   * - Rows
     - Seed
     - Units
     - Rule
   * - M01 to M30
     - ``cimbalom-psk``
     - every unit
     - before the rule for design logic; some rows sit in a cover property and in
       defaults
   * - M31 to M60
     - ``cimbalom-psk-logic``
     - every unit but the loops
     - design logic, shares by lines of logic
   * - M61 to M67
     - ``cimbalom-psk-loops``
     - loops
     - the loops' share at the same density, drawn from their committed files of that
       time
   * - M68 to M72
     - ``cimbalom-psk-tx``
     - transmitter
     - the transmitter's share at the same density, drawn from its files as first
       committed
   * - M73
     - ``cimbalom-psk-tx-2``
     - transmitter
     - one control row in place of M69, drawn from the transmitter's files of that time
   * - M74 to M77
     - ``cimbalom-psk-eq``
     - equalizer
     - the first equalizer's share at the same density, drawn from its committed files;
       M74, M75 and M77 left the table when the rebuild removed their lines
   * - M78 to M91
     - ``cimbalom-psk-eq-2``
     - equalizer
     - the rebuilt equalizer's share at the same density, less M76, whose line it kept
   * - M92
     - ``cimbalom-psk-eq-3``
     - equalizer
     - one row in place of M89, whose line left when the adder trees became generate
       blocks, drawn from the equalizer's files of that time

.. list-table:: Lines of logic at the second draw
   :header-rows: 1

   * - Unit
     - Files
     - Lines of logic
     - Rows
   * - channelizer
     - ``rtl/chz``
     - 234
     - 4
   * - front end
     - sequencer, sine table, mixer, matched filter
     - 221
     - 4
   * - frame
     - frame sync, ToA window, epoch unit
     - 467
     - 7
   * - time
     - NCO, edges, discipline loop, selector
     - 598
     - 9
   * - registers
     - ``rtl/regs``
     - 330
     - 5
   * - common
     - FIFO, pipelined adder and multiplier, RAM wrappers, reset synchronizer
     - 46
     - 1
   * - top
     - ``rtl/top``
     - 13
     - 0

The other units held 1909 lines of logic at the second draw. The loops (carrier and timing
recovery) held 416 at the third, so their share at the same density is 30 x 416 / 1909 =
6.5, rounded to seven rows. The transmitter (``rtl/tx``) held 326, so its share is
30 x 326 / 1909 = 5.1, rounded to five rows, three of control and two of datapath.
M73 replaces M69, whose line was lost to a later change of the framer.
The equalizer (``rtl/demod/cbm_eq``) held 245, so its share is 30 x 245 / 1909 = 3.85,
rounded to four rows, two of control and two of datapath. Rebuilt on the one-echo model it
holds 954 lines of logic, a share of 30 x 954 / 1909 = 14.99, rounded to 15 rows. M76 kept
its line through the rebuild, so 14 rows were drawn, seven of control and seven of
datapath. M50's line moved down by eleven lines when the register block gained the
equalizer's windows, and its text also stands at another place in the file, so the row
names the new line number.

Running
-------

``make mutants`` runs every row of the units listed in ``dv/mutants/enabled_units.txt``,
``JOBS`` rows at a time (the number of cores unless set), each in its own copy below
``$(BUILD)/mutants``. It
fails on a row that survives, does not build or has lost its line. A survivor listed in
``dv/mutants/known_survivors.txt`` is reported as a known issue and does not fail the
target. A survivor listed in ``dv/mutants/waivers.txt`` passes, and at most two may be
listed there. ``python3 dv/mutants/run.py --rows M31 M32`` runs chosen rows alone.

Proofs
------

A test entry of the form ``eqy:<module>:<signal>+<signal>`` proves the row's fault
equivalent instead of killing it. A signal written ``q:<register>`` stands for the next
state of that register. ``dv/kill/equiv.py`` reads the module from the tree and
from the faulted copy as for synthesis, with its submodules as black boxes, and cuts both
to the combinational fan-in of the named signals, up to registers and ports. Only the
ports of the two cuts are matched, and eqy proves every named signal equal. The named
signals must be all that the faulted line reaches before a register, which is checked by
reading when the entry is written, and again whenever the module changes. A cut whose
ports differ, or a signal that is not found, fails the row. Each proof was also run
against a fault that does change the cut (M51 for the register image, and an off-by-one
saturation bound and compare for the carrier loop and the matched filter), and failed.

Sequential proofs
-----------------

A test entry of the form ``sby:<proof>`` proves the row's fault equivalent with
SymbiYosys, using ``formal/<proof>.sby``. A miter holds the unit twice, ``u_gold`` and
``u_gate``, with the same inputs, and asserts every output equal, unbounded. A
SystemVerilog configuration at the end of the miter's file binds ``u_gate`` to the
library ``gate``. The job's file list names that library's files with the destination
``gate/``, and the runner reads them from the row's faulted copy and every other file from
the tree. The row's file must be one of them, or the row fails. Every task of the job
must end in PASS. A failed or undecided proof, an error, or a run longer than 600 s leaves
the row a survivor. A row with ``sby`` entries is decided by its proofs alone. Run in the
tree, a job compares the unit with itself.

.. list-table::
   :header-rows: 1

   * - Proof
     - Row
     - Tasks
     - Size
     - Method
   * - ``mutant_toa``
     - M39
     - ToA estimator miter
     - ``NumChannels`` = 2
     - k-induction, depth 4
   * - ``mutant_mf``
     - M45
     - sequencer guarantee, mixer relay, matched filter miter
     - ``NumInputs`` = 1, ``NumChannels`` = 2
     - PDR for the first two, k-induction with depth 3 for the miter
   * - ``mutant_eq_search``
     - M79, M90
     - equalizer search evaluation miter
     - one instance of ``cbm_eq_engine_search`` per copy
     - k-induction, depth 3

The sizes are those of the small build. Every input is free apart from the assumptions in
the table below, and reset is asserted in the first cycle.

.. list-table:: Assumptions
   :header-rows: 1

   * - Proof
     - Assumption
     - Source
   * - ``mutant_toa``
     - at least 16 cycles between two tokens of a channel below ``NumChannels``
     - Frame sync, time of arrival and epoch unit, introduction and Fixed latencies (a
       token every 16 cycles per channel)
   * - ``mutant_mf`` miter
     - a token with ``data_valid`` set has a channel below ``NumChannels``
     - Front end, Token stream (the absent channels' slots carry no data), proved by the
       sequencer and mixer tasks
   * - ``mutant_mf`` mixer
     - the same condition at the mixer's input
     - proved by the sequencer task
   * - ``mutant_eq_search``
     - each copy's search memory at its input is its own, and the two are related: equal,
       or invalid in the gold copy and valid with lag zero in the faulted copy
     - the engine passes the memory from a result through the channel's track counters
       into its next request unchanged, and a clear sets it to zero in both copies
       (Equalizer, Search), so the relation that the proof asserts at the outputs holds
       at the inputs
   * - ``mutant_eq_search``
     - no threshold before the noise sum is ready, and no square past the 24th lag
     - the unit's own assertions ``a_threshold_early`` and ``a_square_overrun``, checked in
       every simulation

The three tasks of ``mutant_mf`` form an assume-guarantee chain. The sequencer task proves
that every token that ``cbm_seq`` issues with data names a present channel. The mixer
task proves that ``cbm_mixer`` keeps this property when it holds at its input, and the
miter uses it as its assumption.

The ToA proof depends on the token spacing. A strobe that followed a reset token of its
channel by three cycles or less would read the fill count before the reset token clears
it, and the run counts of the two copies would then stay apart. The unit's own assertions
check this order only for a strobe ahead, not for a reset token ahead. This was found by
reading the RTL and was not run.

Two parts are black boxes in both copies, and their outputs are assumed equal in both.
This holds because both start equal and their inputs are asserted equal, so the first
cycle in which the inputs would differ fails the proof.

.. list-table:: Black boxes
   :header-rows: 1

   * - Proof
     - Part
     - Inputs asserted equal
   * - ``mutant_toa``
     - history RAM tiles
     - request, write enable, address, and the write data of a write
   * - ``mutant_mf``
     - product pipelines
     - ``operand_valid_q1``, operands and coefficients

The miters strengthen the induction with asserted invariants on both copies. Every
register of the two copies is equal, except the ToA run counts. A channel's two run counts
may differ only while its window is empty (fill count 0) and neither is 64, so neither
reads as a complete window, and the next strobe restarts the window and writes both. A
token in the ToA pipeline is its channel's latest, which a counter of cycles since each
channel's token tracks, so its fill count read is current and a strobe that does not
restart finds a filled window. In the matched filter, a header with data at the start of
the delay line names a present channel. Defining ``OUTPUTS_ONLY`` leaves these invariants
out for a bounded search of the outputs.

The search proof asserts every output of the two copies equal except the memory, which
must keep the relation above, and strengthens the induction with every other register
equal and the peak's lag a search lag once a lag has been squared. A memory that is valid
with lag zero is never near a peak, because every search lag is 2 or more, so M79's
faulted copy, which keeps such a memory after a window without a detection, behaves as the
tree. M90 narrows the cast of the peak lag before a shift whose width the assignment sets,
so the shifted value is the same.

Each proof was run against a fault that changes the behaviour, with the results below.
The run count set to 1 instead of all ones on a reset token is proved equivalent by
``mutant_toa``, because any value other than 64 reads as an incomplete window.

.. list-table:: Faults that fail the proofs
   :header-rows: 1

   * - Proof
     - Fault
     - Result
   * - ``mutant_toa``
     - run count set to 64 on a reset token
     - not proved, because the run count invariant fails at induction. A bounded run of 12
       cycles with ``OUTPUTS_ONLY`` finds the request's snapshot differing at step 7.
   * - ``mutant_mf`` miter
     - header compare made ``< NumChannels - 1``
     - not proved, because the product pipelines' valid input differs
   * - ``mutant_mf`` sequencer
     - absent slots marked valid in ``cbm_seq``
     - counterexample at step 2
   * - ``mutant_mf`` mixer
     - output ``data_valid`` taken from ``slot`` in ``cbm_mixer``
     - counterexample at step 9
   * - ``mutant_eq_search``
     - a track started on one detection (``&&`` made ``||`` in the start condition)
     - not proved, the start output differs at induction
   * - ``mutant_eq_search``
     - the memory lag of a window without a new memory set to all ones
     - not proved, the memory relation fails at induction

Directed tests
--------------

The tests in ``dv/kill`` were written for faults that the unit and system tests missed.
Their expected values come from the specification.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``kill_mf``
     - matched filter output against its formula, bit for bit, with odd samples on the
       rounding step, reset tokens into full delay lines, refused accesses and the
       windows of absent channels
   * - ``kill_timing_reset``
     - timing unit after reset tokens: first strobe on time, kinds alternating, the
       interval as the strobe step while the loop is idle, ``sym_lock`` clear on the
       reset token
   * - ``kill_timing_clamp``
     - full-scale timing gains, so that every strobe step is a clamp value of ``corr``
       or ``integ``, both limits of ``corr`` and the one-sample floor of W reached
   * - ``kill_timing_integ``
     - integral gain alone, reaching the integrator limit of 2^28 from one LSB of error
       while unlocked, so that every step is the interval or the interval +-256
   * - ``kill_timing_eye_closed``
     - no timing gain and symbol edges on the on-time strobes, so that the eye level
       stays negative and ``sym_lock`` never sets
   * - ``kill_chz_soft_reset``
     - every channelizer bin exactly zero for a zero input after a soft reset
   * - ``kill_carrier_restart``
     - timing and carrier units on noise alone: no carrier lock, and the loop cleared
       exactly at every 1024th ready on-time strobe after the reset, found as the largest
       step of ``corr_o.freq``
   * - ``kill_carrier_near_lock``
     - timing and carrier units with a noise-free signal whose carrier lock level holds
       still, carrier lock never declared, and ``car_lock_off`` set so that half of it is
       the level, one above and one or two below it; every frequency step of the aid
       against the specification's gain rule, full gain at equality and half gain above
   * - ``kill_sys_priority_up``
     - a channel of higher priority enabled after the jam becomes the reference
   * - ``kill_sys_priority_over_esn0``
     - priority ranks ahead of a higher Es/N0
   * - ``kill_sys_soft_reset_pair``
     - a loop soft reset between the last marker of a second and the start-of-second
       marker leaves the latter unpaired, so the loop does not jam on it

Removed rows
------------

A row leaves the table only when it does not build or its line is gone. The RTL rewrites
of the sequencer, the ToA window, the channelizer arithmetic, frame sync and the timing
loop removed the lines of six rows of the first draw.

.. list-table::
   :header-rows: 1

   * - Row
     - File
     - Reason
   * - M01
     - ``rtl/demod/cbm_seq.sv``
     - output frame now run from a delayed copy of the shared frame counter
   * - M05
     - ``rtl/time/cbm_toa.sv``
     - spacing check rewritten from registered reads
   * - M07
     - ``rtl/chz/cbm_chz_cmul.sv``
     - carry-in of the split product replaced by plain operators
   * - M14
     - ``rtl/demod/cbm_framesync.sv``
     - threshold registered per channel and compared squared
   * - M20
     - ``rtl/demod/cbm_framesync.sv``
     - flywheel window bounds registered
   * - M29
     - ``rtl/demod/cbm_timing.sv``
     - correction clamp moved to a later stage, on a registered sum
   * - M69
     - ``rtl/tx/cbm_tx_frame.sv``
     - the drawn line's text now stands on three lines of the framer, so it is no longer
       found

Equalizer rows
--------------

The first equalizer's rows were drawn with
``python3 dv/mutants/draw.py --count 4 --seed cimbalom-psk-eq --units equalizer --revision HEAD``.
Three of them (M74, M75, M77) left the table with the lines that the rebuild removed, and
M76 kept its line. The rebuilt equalizer's rows were drawn with
``python3 dv/mutants/draw.py --count 14 --seed cimbalom-psk-eq-2 --units equalizer`` and
M92 with ``--count 1 --seed cimbalom-psk-eq-3``, each from the committed files, and the
table was committed before they were run. They name the equalizer's unit tests, fastest
first, and were run alone with ``python3 dv/mutants/run.py --rows`` and their names. The
unit cases ``eq_unit_zero_input`` and ``eq_unit_tap_range`` were written after M91 and M87
survived the first run.

.. list-table::
   :header-rows: 1

   * - Row
     - Kind
     - Fault
     - Outcome
   * - M76
     - datapath
     - the fill count in ``cbm_eq_control`` read as all ones on a reset token
     - killed by ``eq_unit_race``
   * - M78
     - control
     - the engine's queue served while it is empty
     - killed by ``eq_unit_off``
   * - M79
     - control
     - the search memory kept after a window without a detection
     - proved equivalent by ``mutant_eq_search``
   * - M80
     - control
     - the neighbour after the peak left open after the search restarts
     - killed by ``eq_unit_adapt_off``
   * - M81
     - control
     - the pulse table's acknowledge withheld
     - killed by ``eq_unit_access``
   * - M82
     - control
     - a request queued for every channel but its own
     - killed by ``eq_unit_access``
   * - M83
     - control
     - the tap write flag of the multiplier results inverted
     - killed by ``eq_unit_off``
   * - M84
     - control
     - a tap slot taken only when both of its cycles are
     - killed by ``eq_unit_access``
   * - M85
     - datapath
     - the engine writing the active tap bank
     - killed by ``eq_unit_access``
   * - M86
     - datapath
     - the engine's row counter started at all ones
     - killed by ``eq_unit_block``
   * - M87
     - datapath
     - the negative end of the tap range lost to a width overflow
     - killed by ``eq_unit_tap_range``
   * - M88
     - datapath
     - the search window's block count started at all ones
     - killed by ``eq_unit_adapt_off``
   * - M90
     - datapath
     - the peak lag cast narrower before the shift that forms the start delay
     - proved equivalent by ``mutant_eq_search``
   * - M91
     - datapath
     - the taps of unused rows written as all ones
     - killed by ``eq_unit_zero_input``
   * - M92
     - control
     - a product subtracted instead of added in the sum behind the delay
     - killed by ``eq_unit_block``

Results
-------

``make mutants`` in the release run of CI (``JOBS=8``) gave the following for the 61 rows
of the three draws, in about 70 s.

.. list-table::
   :header-rows: 1

   * - Outcome
     - Rows
   * - killed by a test
     - 53
   * - proved equivalent by eqy (M08, M21, M23, M25)
     - 4
   * - proved equivalent by a sequential proof (M39 in 30 s, M45 in 20 s)
     - 2
   * - waived
     - 2
   * - known survivor
     - 0

``make mutants`` in the clean-clone ``.ci/run`` of the tree with the equalizer ran all 70
rows of the table: 61 killed by a test, 7 proved equivalent, the same 2 waived and no
survivor.

The transmitter's rows were run alone with
``python3 dv/mutants/run.py --rows M68 M70 M71 M72 M73``. All five were killed, M68, M70
and M71 by ``tx_unit_disable`` and M72 and M73 by ``tx_unit_soft_reset``.

.. list-table:: Survivors
   :header-rows: 1

   * - Row
     - State
     - Reason
   * - M06
     - waived
     - The fault sits in a cover property, which synthesis leaves out.
   * - M26
     - waived
     - The mid sample forced on a reset token reaches the Gardner error only at strobes
       before the first ready one, where the loop does not update, and the first mid strobe
       overwrites it. ``kill_timing_reset`` runs this path.
