Known issues
============

Every failing test, missed target, unbuilt feature and known weakness of the block is listed
here with its reason. A failing test stays in the suite and is named in
``dv/known_failing.txt``, so that CI reports it without failing.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Reason
   * - ``loops_acq_4``, ``loops_acq_5``, ``loops_acq_7``
     - The loop testbench's timing error reaches 0.071, 0.052 and 0.056 symbol RMS on these
       seeds against its 0.05 limit. The timing error wanders slowly at roll-off 0.25, most
       likely Gardner self-noise at high samples per symbol. A change of loop bandwidth did
       not remove it.
   * - ``sys_random_init``
     - From some random two-state start states of the simulator's trial mode the first PPS or
       10 MHz strobe at local time zero is missed. The periods of those two generators are
       constants on nets, and the trial mode appears to keep a drawn value on a net that
       only a constant drives. Every register of the time NCO and the edge generators has a
       reset, and the same case passes from a normal start and from other seeds.
   * - ``rx_wrap_5m``
     - The reference model, not the block, slips a symbol in epochs 1 and 2 at 5 MBd when
       the average on-time power sits near an octave boundary of the loops' power
       normalization. The block decodes every frame. The same case at mid-octave power
       (``rx_wrap_5m_mid``) passes.

Targets and checks not met
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Item
     - State
   * - Mutation testing
     - 14 of the 30 deliberate faults are killed (``make mutants``). The other 16 are listed
       in ``dv/mutants/known_survivors.txt`` with their reasons. Five are equivalent by
       reading but not proved, and the others need a directed test or a proof. The
       requirement is that
       every survivor gets a test or a proof, with at most two waived.
   * - Timing with an ideal clock
     - ``make synth`` meets 3.0 ns at the slow corner by the synthesis step's layout
       estimate in both builds. Timed with an ideal clock and unbuffered wires, the small
       build still has about 100 failing endpoints, worst about -310 ps, in the time NCO's
       nanosecond and seconds adds, the discipline loop's holdover sums, the edge
       generators' code product from a configuration register, the DC stage from its
       configuration register and the selector's channel-agreement compare. The figure
       moves by 100 to 250 ps from run to run on the same RTL, because synthesis trades
       estimate slack for area.
   * - Place and route, equivalence, gate-level simulation
     - Not run. ``make pnr``, the equivalence check of the routed netlists and the
       gate-level run from X belong to the release flow and have not been built.
   * - Coverage cover points
     - Line and branch coverage are 95.6% and 93.3% (``make coverage``), but not every cover
       point of the RTL is hit (26 of 38), and the discipline loop (87.3% of lines, 76.0% of
       branches) and the register counters (75.0% of lines) are below 90% on their own.
   * - ``sys_jam`` under Verilator
     - The coverage run of ``sys_jam`` under Verilator ends with one failed check of 148,520,
       where the simulator passes all of them. The difference between the two simulators
       has not been traced.

Weaknesses
----------

- The sync threshold is an absolute soft-symbol level and the block has no AGC, so software
  must set the threshold for the input level. The loops normalize their detectors by a power
  of two below the average power, so their gains step by a factor of two across an octave
  boundary of the signal power.
- The carrier loop restarts after 1024 on-time strobes without carrier lock, a fixed count
  with no register. A signal that returns just after the frequency integrator has walked
  out of the aid's pull-in range waits for the next restart, up to 1024 symbols, which at
  1.25 MBd with 250-symbol epochs could exceed the four-epoch acquisition target. Signal
  gaps were run at 5 MBd only.
- Symbol lock can toggle on noise alone during a signal gap, because the eye level then sits
  between the lock thresholds, and a strong return can set carrier lock for a few strobes
  before the power average settles.
- The discipline loop's ``third_enable`` is reserved and does nothing, and the timecode's
  leap field is passed to software but not acted on.
- The record stream carries bits 6:0 of the timecode's status field. Bits 19:7 are zero in
  the signal format and are not carried.
- A 2 to 3 ns difference between the block's and the model's mean ToA is not explained, and
  bin 11 of the large build shows the largest one.
- The timing loop's integrator clamp limits the symbol-rate offset to about 29 ppm at an
  8.5-sample half-symbol interval.
- The timing and carrier loops use their multipliers on every cycle rather than sharing them
  over the two cycles of a slot, which costs area.
- A hunt-mode detection sets frame lock even when that frame's CRC then fails. Only
  flywheel misses clear such a lock.
- The mixer and the matched filter report no saturation flag, and have no unit test. They are
  tested through the top-level tests only.
- A coefficient RAM access waits for the unit's acknowledge without a time-out. Every unit
  acknowledges within a few cycles.
- The selector's reseed of a channel's average after four outliers in a row is not
  exercised, and a build-out taken on a switch to another channel after holdover is not
  tested.
- TIME_VALID above 1,024 epochs per second comes one simulated second after the jam and is
  not reached by the tests.
- The isolation proof of the sequencer does not cover one input's channelizer stopping in
  one copy only.
