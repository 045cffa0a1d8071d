Time NCO, edge generators, reference selector and discipline loop
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The time side keeps local time and steers it to the master. The time NCO
(``cbm_nco``) advances local time every cycle and drives four edge generators
(``cbm_edge``): PPS, 10 MHz, the programmable output and the internal epoch tick. The
reference selector (``cbm_refsel``) reads every epoch record, keeps per-channel quality
and offsets and picks the reference. The discipline loop (``cbm_dpll``) turns the
reference's phase error into the NCO's frequency word, jams local time on first lock and
holds the frequency when the reference is lost.

Local time
^^^^^^^^^^

Local time is ``local_time_t``: 48-bit seconds, 30-bit nanoseconds (0 to 10^9 - 1) and a
48-bit fraction of a nanosecond. After reset it is zero. Its first cycle is the sixth after
the first cycle in which an APB access may start, and before it ``time_o`` and
``increment_o`` are zero (as ``NCO_TIME`` and ``NCO_INCREMENT`` read). Every cycle it
advances by the increment in force, which is the nominal increment plus the loop's
frequency word:

    I = clamp(``nominal_inc`` + F)

where ``nominal_inc`` is unsigned 4.48 ns and F is the signed 40-bit frequency word in
units of 2^-48 ns per cycle. A sum of zero or less gives I = 2^-48 ns, and a sum of 16 ns
or more gives the largest 4.48 value, so local time never stands still. The seconds count
modulo 2^48, so after 2^48 - 1 s local time goes on from 0 s, and every generator takes 0 s
as the next whole second. Apart from this wrap and a step cycle (below), local time never
runs backward.

The accumulator is a one-cycle recurrence on the nanoseconds and fraction taken as one
78-bit word. The sum with the increment and the same sum less one second are formed side
by side, and the sign of the second picks one. The seconds count takes the wrap one cycle
later, and the published time is the realigned copy delayed to match the edge
generators, so every published value is a consistent (seconds, ns, fraction) triple.
The sum of the nominal increment and the loop word is registered and clamped in the next
stage. ``nominal_inc`` and ``code_scale`` are registered once inside the NCO before use,
so a new nominal increment takes one cycle longer to reach ``increment_o`` than a new loop
word. ``code_scale`` is delayed as much as ``nominal_inc``, so a pair committed together
takes effect on the same interval and every code comes from a matching pair.

The NCO publishes ``time_o`` and ``increment_o``, the increment of the interval that
starts at ``time_o``. In a cycle that is not a step cycle (below), the next cycle's
``time_o`` equals ``time_o`` + ``increment_o`` exactly. ``epoch_count_o`` counts epoch
ticks since reset and steps in the cycle after each epoch strobe. ``jam_count_o`` counts
step cycles since reset and steps in the cycle after each one. Both wrap.

``epoch_o`` (``epoch_tick_t``) repeats the epoch strobe as ``tick`` with the boundary it
marks: its second, its nanoseconds and its epoch number within the second (nanoseconds / P,
zero at the second). ``stepped_o`` is high in the step cycle (below), the cycle whose
interval ends at the stepped time.

Frame stamps
^^^^^^^^^^^^

In every cycle in which ``frame_phase_i`` is 0 (the frame counter has just stepped), the
NCO captures ``frame_i``, ``time_o``, ``increment_o``, ``epoch_count_o`` and
``jam_count_o`` of that cycle into ``frame_stamp_o``. The stamp holds until the next step,
and ``frame_stamp_valid_o`` is asserted for one cycle in the cycle after the capture.

Edge generators
^^^^^^^^^^^^^^^

Each generator has a period in whole nanoseconds that divides 10^9, so its edges fall on
a grid aligned to the second.

.. list-table::
   :header-rows: 1

   * - Generator
     - Period
     - Output
   * - PPS
     - 10^9 ns
     - ``pps_strobe_o``, ``pps_code_o``
   * - 10 MHz
     - 100 ns
     - ``ref10m_strobe_o``, ``ref10m_code_o``
   * - programmable
     - ``nco_cfg_t.prog_period``
     - ``prog_strobe_o``, ``prog_code_o``
   * - epoch tick
     - ``nco_cfg_t.epoch_period``
     - internal, also the commit point of shadow registers

A generator asserts its strobe in the cycle whose interval [``time_o``, ``time_o`` +
``increment_o``) contains its next edge E, and gives the sub-cycle code

    code = min(round((E - ``time_o``) x S), 0xFFFF)

where S is ``nco_cfg_t.code_scale``, unsigned Q16.16 in codes per nanosecond, set to
2^32 / (nominal period in ns). For the 3.0 ns nominal increment S = 0x5555_5555. The
distance E - ``time_o`` is truncated to 20 fraction bits before the product, and round
means half up. The 24 x 32-bit product is registered twice. A converter rebuilds the edge
as ``time_o`` + code / S.

The code saturates rather than wraps. While the increment is above nominal the exact
product can reach 65,536 or more, and the code then reads 0xFFFF. The rebuilt edge is then
early by at most 1 + (I - nominal) / nominal x 65,536 code steps, which is 1.66 steps
(76 fs) at 10 ppm. An edge within half a code step of the end of a nominal
interval also rounds to 0xFFFF. An assertion fails if a saturated product exceeds 65,792
codes, because that can only come from a scale that does not match the increment.

The generators work on the accumulator's time five cycles before it is published and
delay their outputs to match, so the strobe and ``time_o`` of one cycle always belong
together. A new ``prog_period`` or ``epoch_period`` is taken five cycles before the
published cycle that first uses it. A generator can strobe at most once in three cycles,
so every period must be at least 16 ns.

After reset every generator's next edge is 0 s, so all four strobe in the first cycle of
local time with code 0. Before the first reset the outputs follow the power-up state of the
registers and can strobe at the first clock edge, so only strobes after reset count. When
a generator's period changes, its next edge becomes the next whole second, and it is
silent until then.

Jam and software load
^^^^^^^^^^^^^^^^^^^^^

Local time changes by other than the increment only in a step cycle. There are two
causes:

- A loop jam (``jam_i`` with ``jam_step_i``, a ``time_step_t``) adds a signed step: the
  interval of the step cycle ends at ``time_o`` + ``increment_o`` + step. The step is
  sec x 10^9 + ns + frac x 2^-48 ns with sec signed and ns below 10^9.
- A software load (``load_i`` with ``load_time_i``) sets local time: the cycle after the
  step cycle shows exactly ``load_time_i``.

In a step cycle no generator strobes, and ``stepped_o`` is high. PPS, 10 MHz and the
programmable generator take the next whole second of the new time (new seconds + 1, 0 ns)
as their next edge, so they resume together at that second with no burst. When that first
edge of the new time falls in the cycle after the step cycle, the same generator's strobe in
the cycle before the step cycle, an edge of the old time, is dropped to keep strobes three
cycles apart. The epoch tick
resumes sooner, at the first epoch boundary more than 1,023 ns after the new time. With N
the new time's whole nanoseconds (its fraction is dropped) and P the epoch period, the
generator adds 1,024 to N, carrying into the next second when the sum reaches 10^9,
divides the sum by P one quotient bit per cycle and takes the least multiple of P not below
it, which is the next second when it reaches 10^9. The boundary is compared with time from
the 38th cycle after the step cycle, under 610 ns at the largest increment, so it is never already past. The first epoch tick after a step
therefore comes more than 1,023 ns and at most P + 1,023 ns of local time after the new
time, and commits and the transmitter resume within one epoch. ``jam_count_o`` increments,
and for a software load ``loaded_o`` is asserted in the step cycle.

TIME_VALID (``time_valid_o``) belongs to the loop jam. It rises in the cycle after the
first PPS strobe that follows a loop jam's step cycle. A software load clears it and
cancels one that is pending, and so does ``valid_clear_i`` (the discipline loop's soft
reset). A later loop jam while TIME_VALID is set leaves it set.

A load presented in the cycle of ``jam_i`` or in any of the nine cycles after it, before the
jam's step cycle, drops the jam. Local time then runs as it would have without the jam
until the load's step cycle, steps once, to the loaded value, and ``jam_count_o``
increments once. The jam does not set TIME_VALID. A load presented up to five cycles after
``jam_i`` reaches the NCO before the generators take the jam, and they run as they would
have without it. From the sixth cycle after ``jam_i`` the generators hold the jammed time,
so for a load presented six to nine cycles after ``jam_i`` no generator strobes from the
cycle in which the jam would have stepped to the load's step cycle, and a strobe that gave
way in the cycle before the jam's step cycle, because the jammed time's first edge fell in
the cycle after it, stays dropped. The generators then resume as after any step. A load
presented in the jam's step cycle or later is a second step. A jam presented after a load
is a new jam. When ``jam_i`` is high in consecutive cycles, only the first of them presents
a jam.

.. list-table:: Fixed latencies of the NCO
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - ``freq_i`` changes
     - ``increment_o`` shows the new increment
     - 9
   * - ``nominal_inc`` changes
     - ``increment_o`` shows the new increment
     - 10
   * - ``code_scale`` changes
     - first strobe whose code uses the new scale
     - 10
   * - ``jam_i``
     - step cycle
     - 10
   * - ``load_i``
     - step cycle (``loaded_o``)
     - 7
   * - cycle with ``frame_phase_i`` = 0
     - ``frame_stamp_valid_o``
     - 1
   * - edge generator input time
     - ``time_o`` and the strobe of the same interval
     - 5

Reference selector
^^^^^^^^^^^^^^^^^^

The selector reads ``epoch_record_t`` (``record_valid_i``, one cycle), the channels'
``chan_cfg_t`` (``enable``, ``priority_level``, ``epoch_period``), the current generation of
every channel (``gen_i``), the channels' lock-loss event pulses, ``sel_cfg_t``, the
transmitter's active ``enable`` and ``ref_id`` (``tx_enable_i``, ``tx_ref_id_i``) and each
channel's equalizer state and change pulse (``eq_state_i``, ``eq_change_i``). A record
is ignored when its channel is disabled or its ``gen`` differs from the channel's current
generation. Each accepted record waits in its channel's slot and is served in channel order,
one at a time. The quality tracker with the eligibility rules (``cbm_refsel_quality``), the
marker checks with each channel's pair history and average (``cbm_refsel_marker``) and the
ranking with the switch and build-out (``cbm_refsel_rank``) are modules of their own under
``cbm_refsel``.

Every accepted record updates the channel's quality: lock (carrier, symbol and frame lock
all set), Es/N0 and a 15-record CRC history. A lock-loss or frame-lock-loss pulse, or a
change of the channel's generation, clears the channel's lock at once. A change of
generation also clears the channel's pair history and average. An epoch marker is
a record with ``crc_ok`` and ``toa_valid`` set, and only markers reach the steps below.

Epoch number. The master time of a marker is timecode seconds + n P, where P is the
channel's ``epoch_period`` and n is its epoch number in the second. Before the loop has
jammed local time (``jammed_i`` low), n is the index field when there are at most 1024
epochs per second (1024 P >= 10^9). Otherwise only a marker whose status flags the start of
a second has a known n (0), and other markers carry no offset. Once the loop has jammed,
n is the value that matches the index modulo 1024 and puts the master time nearest the
ToA. The marker is dropped and counted (``index_mismatch_o``) when that n falls outside
[0, 10^9 / P) or when the ToA's seconds differ from the timecode's by more than one. A
marker whose ToA lies more than P / 2 from the master time of n is counted in the same way
but is not dropped. It goes on to the outlier test, so a wrong index is rejected there as an
outlier, and local time that drifted in holdover by more than half a period (up to 512 P) is
taken back once the channel's average has been reseeded. Before the jam, a
start-of-second marker with a nonzero index, or an index with n P >= 10^9, is dropped and
counted in the same way. Note that the selector uses the loop's jam, not TIME_VALID, so
that markers in the up to one second between the two carry offsets.

Offset. The offset is o = ToA - master time, kept as a ``time_step_t`` for the jam and as a
phase in 2^-16 ns (signed 40 bits, saturated at +-2^23 ns) for the loop.

Pairs. A marker pairs with the channel's previous marker when it is the next epoch, both
ToAs lie in the same or adjacent seconds, and the ToA spacing is within ``outlier_thresh``
of P. The next epoch has the same timecode seconds and the previous index + 1 (modulo
1024), or the next seconds, index 0 and the start-of-second flag. A dropped marker leaves
the channel's previous marker as it was. Before the loop has jammed, a paired marker with
a known n, lock, Es/N0 at least ``min_esn0`` and ``epoch_period`` equal to the local epoch
period asks the loop to jam (``jam_ok``), and its channel becomes the reference, provided
the channel may be taken (below) and its equalizer is off or settled.

Outliers. After the jam each channel keeps the average a of its marker phases,
a <- a + (p - a) >> ``offset_avg_shift``, seeded by its first marker. A marker whose phase
differs from its own channel's average by more than ``outlier_thresh`` is an outlier: it is
counted (``outlier_o``), is not averaged and does not reach the loop. The fourth outlier in a
row reseeds the average with its phase. The reference's markers are tested in the same way.

Reference enable and own carrier. A channel may be taken as reference only while its bit of
``ref_enable`` is set (all bits are set after reset) and it does not carry the block's own
timecode. The selector keeps the reference ID of each channel's latest record with a valid
CRC. While the transmitter's active configuration is enabled (``tx_enable_i``), a channel
whose kept reference ID equals the transmit reference ID (``tx_ref_id_i``) is the block's own
carrier, looped back or steered by this block, and is never taken. A channel with no valid
record since reset or the loop's soft reset has no kept ID and is not excluded this way.

Eligibility. A channel is eligible when it may be taken, it is enabled and locked, its Es/N0 is at least
``min_esn0``, its last ``crc_window`` records passed CRC (records missing from a shorter
history count as passed), its ``epoch_period`` equals the
local epoch period, its average is seeded, fewer than ``lost_epochs`` epoch ticks have
passed since its last marker, its equalizer is off or settled (``eq_state_i`` fields
``on`` and ``settled``), and, while a reference is live, its average is within
``outlier_thresh`` of the reference's. A lost reference's average is never used for this
comparison.

Selection. After each record the selector ranks the eligible channels by
``priority_level`` (higher wins), then by Es/N0, then by the lower channel number. Once the
loop has jammed, the best channel replaces a live reference when the reference is no longer
eligible (and its average is seeded), when the best has a higher priority, or when it has
the same priority and an Es/N0 above the reference's by more than ``switch_margin[15:0]``.
Without a live reference the best channel is taken at the end of the next record's
service. A channel is taken only if it is still eligible and not lost when the ranking
ends, so a channel that leaves eligibility while the others are ranked waits for the next
record. Every change of reference, and every take after holdover, pulses ``ref_switch_o``.

Build-out. The loop sees e = p - b, where p is the reference's phase and b the build-out.
At the first used marker of a new reference (after a switch or after holdover), b is set
to p - e_last, where e_last is the last error passed to the loop, so the error is
continuous and local time does not step. At every later reference marker b first moves
toward zero by at most ``buildout_step`` (2^-16 ns) and then e = p - b is passed on. The
channel that asks for the jam becomes the reference without build-out, and b stays 0 at its
first marker after the jam.

Loss. The reference is lost at once, mid-epoch included, when a lock-loss or
frame-lock-loss pulse arrives for it, its generation changes, it is disabled, one of its
records shows a lock flag clear, ``lost_epochs`` epoch ticks pass without a marker from
it, or it may no longer be taken (its ``ref_enable`` bit is cleared by a commit, or it is
found to be the own carrier). ``ref_live_o`` falls, ``ref_lost_o`` pulses and the loop enters
holdover. The selector later takes the best eligible channel through the build-out, as
after any loss.

Equalizer changes. An ``eq_change_i`` pulse counts when the channel's equalizer is on in
the cycle of the pulse or was on in the cycle before, so a change to an equalizer that
stays off (a step or pulse constant committed, a tap written) has no effect on the
selector. The equalizer must show the state that the change leaves in the cycle of its
pulse. A counted change on the live reference drops it at once by the loss path above:
``ref_live_o`` falls and ``ref_lost_o`` pulses in the next cycle, as for a lock-loss pulse,
and the loop enters holdover. The loss is counted and raises the interrupt as any other
loss, and software can read the channel's equalizer status to tell the cause.

After such a change the selector waits to resume the same channel. The channel is resumed
when the ranking at the end of a record's service, by the usual rules, makes it the best
eligible channel, which is no earlier than the record after its equalizer is off or settled
again. It is resumed without build-out: b keeps its value, or its pending state when the
channel had not yet had a used marker, and the next used marker passes e = p - b, so the
loop removes the change of ToA bias at its own bandwidth. ``ref_switch_o`` pulses at the
resumption. The wait ends, and the next reference is taken through the build-out, when
another channel is taken first (any eligible channel is the best while the changed one is
not settled, so it is taken at the end of the next record's service), when the waiting
channel meets a loss condition above, and at a loop jam, a software load or the loop's
soft reset. A change before the loop has jammed drops the reference with no wait, and
further changes of the waiting channel keep the wait.

A loop jam, a software load and the loop's soft reset clear every channel's pair history
and average, because offsets from before them are on another time scale. A software load
and the soft reset also drop the reference and every held update, including one due for
release in the cycle of the pulse, and the soft reset clears the quality history and the
records waiting.

An update for the loop (``update_o``, one cycle) is released exactly 1024 cycles after the
record that caused it arrived, whatever records were served first, unless that cycle falls
less than 64 cycles after the release cycle of an update held before it (below). Serving
one record takes at most about 50 cycles, so eight records arriving together finish within that time, and
an assertion fails if a record's service ends after its release cycle.

Updates wait in one slot per channel, ``NumChannels`` in all. A channel has at most one
record in any 1,024 cycles, because an epoch lasts at least 16,667 cycles. The reference can
change at the end of every record's service, by a switch or by a take after a loss, so each
channel's next record can give a used marker while the updates of the others still wait.
Because records are served in channel order, updates are not held in the order they are
due. Each is released in its own release cycle (below), and no two records arrive in the
same cycle, so no two updates are released together.

The loop takes an update only when it has finished the previous one, 64 cycles after that
one reached it. When an update is held, its release cycle is therefore the later of its due
cycle and 64 cycles after the release cycle of the update held before it. Two held updates
come this close only when the reference changes at the service of a record. Because records
are served in channel order, an update held later can be due earlier. It then waits for the
update held before it, past its own due cycle. An assertion fails if the loop is given an
update while it is busy.

Discipline loop
^^^^^^^^^^^^^^^

The loop has four states (``loop_state_e``).

.. list-table::
   :header-rows: 1

   * - State
     - Behavior
   * - ``LoopIdle``
     - ``enable`` is low, or the loop has just left reset. No loop update is taken and the
       frequency word follows the integrator. With ``enable`` high the loop moves to
       ``LoopAcquire`` at step 0 after one cycle, and an update in that cycle is taken, as a
       jam update before the jam and with the gains of step 0 after it.
   * - ``LoopAcquire``
     - Before the jam, waits for an update with ``jam_ok``. After it, applies updates with
       the gains of the acquisition table.
   * - ``LoopTrack``
     - applies updates with ``kp`` and ``ki``
   * - ``LoopHoldover``
     - the reference is lost and the frequency follows the holdover averages

Loop equations. With e the phase error (signed, 2^-16 ns), each update computes

    T = floor(e x m x 2^12 / 2^s), clamped to [-2^63 - 1, 2^63]

for the proportional gain word (giving Tp) and for the integral gain word (Ti), then

    I <- sat64(I - Ti)

    F = sat40(floor((I - Tp) / 2^24))

The integrator I is 64 bits signed with 24 bits below the frequency word, so F is its top
40 bits less the proportional term. A positive error (local time ahead of the master)
lowers the frequency. A gain word holds the shift s in bits 29:24 and the mantissa m
in bits 23:0. Bits 31:30 are reserved and must be zero. The gain it gives is
m x 2^(4 - s) frequency-word LSBs per nanosecond of error.

For an epoch period T, a nominal increment tau and a second-order design with natural
frequency wn and damping zeta, the proportional and integral gains per nanosecond are
2 zeta wn T x tau x 2^48 / T(ns) and (wn T)^2 x tau x 2^48 / T(ns). With a 24-bit mantissa
the word covers bandwidths of 0.01 Hz at 20 kHz epochs (s near 33 for the integral gain)
up to 10 Hz at 125 Hz epochs (s near 3), with at least 23 significant bits at every point.

Acquisition. After the jam the loop applies ``acq[0]`` for ``dwell`` updates, then
``acq[1]`` and so on, and enters ``LoopTrack`` after the last step. A step whose dwell is 0
is passed over, one step per cycle.

Jam. The jam step is the negated offset of the jam update, normalized so that its
nanoseconds are below 10^9. The loop asserts ``jam_o`` for one cycle and ``jammed_o`` from
then on. From the jam on, only the frequency is steered and local time is monotonic. Only
the soft reset and a software load clear the jam. A disable keeps it, so after a later
enable the loop applies the next updates with the gains of the acquisition table and does
not jam again. A software load (``time_load_i``), whatever the enable, clears the jam and
returns the loop to ``LoopAcquire`` before the jam (``LoopIdle`` while disabled), keeping
the integrator, so the loop jams again on the next agreeing pair. In the cycle of a load a
lost reference does not start holdover, and an update applied in that cycle changes I and
F but not the state.

Holdover. Each applied update also runs two averages with shift h = ``hold_avg_shift``:

    A <- A + (I - A) >> h

    D <- D + ((I - I_prev) - D) >> h

seeded with A = I and D = 0 by the first update after the soft reset. The averages of an
update are formed 55 cycles after its ``update_i``, with the ``hold_avg_shift`` in force in
that cycle, and take effect when the update is applied. When ``ref_live_i`` falls before
``freq_o`` takes the update's word, holdover starts from A without that update. On entry,
the holdover value H is set to A (to I if no update has been applied), and each epoch tick
adds D, saturated to 64 bits. A tick in the cycle in which ``ref_live_i`` falls, or
earlier, adds no D. F is the top 40 bits of H.
When the selector has a live reference again, the next update leaves holdover: I is set
to H, the state becomes ``LoopTrack`` and the update is applied as usual.

Preload. A preload (``preload_i``) loads I, A and H with the value, clears D and the
saturation flag and sets F to the value's top 40 bits at once. An update in progress, or
one that arrives in the preload's cycle, is dropped.

Saturation. An update that clips I pulses ``integ_saturation`` and sets ``integ_sat_o``,
which stays set until a preload or soft reset.

Soft reset. The loop's soft reset clears I, F, A, D, H, the saturation flag, the jam and
the acquisition step, enters ``LoopAcquire`` (``LoopIdle`` when disabled) and clears
TIME_VALID in the NCO. Local time keeps running, at the nominal increment since F is zero,
and TIME_VALID rises again after the next jam. ``third_enable`` is reserved and has no
effect.

.. list-table:: Event outputs (``time_events_t``, one-cycle pulses)
   :header-rows: 1

   * - Field
     - Pulses when
   * - ``ref_switch``
     - the selector takes a new reference, one cycle after ``ref_switch_o``
   * - ``ref_lost``
     - the reference is lost, one cycle after ``ref_lost_o``
   * - ``holdover_enter``
     - the loop enters holdover
   * - ``jam``
     - the loop requests a jam
   * - ``integ_saturation``
     - an update clipped the integrator
   * - ``time_valid_set``
     - TIME_VALID rose

.. list-table:: Fixed latencies of the selector and loop
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - ``record_valid_i``
     - ``update_o``
     - 1024, later when spaced from the update held before it
   * - ``update_o`` (``update_i`` of the loop)
     - ``freq_o`` takes the new word
     - 64
   * - ``update_i`` with ``jam_ok``
     - ``jam_o``
     - 1
   * - record of the reference
     - NCO increment (sum of the above and the NCO's 9)
     - 1097
   * - setup cycle of a ``CHAN_CTRL`` write that disables the reference
     - ``ref_live_o`` falls
     - 2
   * - ``ref_live_o`` falls (``ref_live_i`` of the loop)
     - ``freq_o`` shows the holdover word
     - 2
   * - epoch tick in ``LoopHoldover``
     - ``freq_o`` adds D
     - 2

Configuration
^^^^^^^^^^^^^

.. list-table:: ``nco_cfg_t``
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``nominal_inc``
     - 52
     - nominal increment, unsigned 4.48 ns, 3.0 ns after reset
   * - ``epoch_period``
     - 30
     - epoch tick period in ns, divides 10^9, at least 16
   * - ``prog_period``
     - 30
     - programmable output period in ns, divides 10^9, at least 16
   * - ``code_scale``
     - 32
     - S, unsigned Q16.16 codes per ns, 2^32 / nominal period

.. list-table:: ``sel_cfg_t``
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``outlier_thresh``
     - 32
     - outlier, pair and agreement threshold, unsigned 2^-16 ns
   * - ``switch_margin``
     - 32
     - Es/N0 margin for a switch at equal priority, bits 15:0 in Es/N0 units (Q8.8)
   * - ``lost_epochs``
     - 8
     - epoch ticks without a reference marker that count as loss, at least 2
   * - ``min_esn0``
     - 16
     - least Es/N0 of an eligible channel, Q8.8
   * - ``crc_window``
     - 4
     - number of most recent records that must have passed CRC, 0 to 15
   * - ``buildout_step``
     - 32
     - largest build-out change per reference epoch, unsigned 2^-16 ns
   * - ``offset_avg_shift``
     - 4
     - averaging shift of the per-channel offset
   * - ``ref_enable``
     - 8
     - channel c may be taken as reference (bit c), all set after reset

.. list-table:: ``dpll_cfg_t``
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``enable``
     - 1
     - loop enable
   * - ``kp``, ``ki``
     - 32 each
     - tracking gain words (shift in 29:24, mantissa in 23:0)
   * - ``acq[i].kp``, ``acq[i].ki``
     - 32 each
     - gain words of acquisition step i
   * - ``acq[i].dwell``
     - 16
     - updates at step i, 0 passes the step over
   * - ``hold_avg_shift``
     - 4
     - averaging shift of the holdover averages
   * - ``third_enable``
     - 1
     - reserved

.. list-table:: Status outputs
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``state_o``, ``acq_index_o``
     - loop state and acquisition step
   * - ``integ_o``, ``integ_sat_o``
     - integrator and its sticky saturation flag
   * - ``freq_o``
     - frequency word in force at the NCO's input
   * - ``jammed_o``
     - the loop has jammed since its last soft reset or software load
   * - ``ref_live_o``, ``ref_channel_o``
     - a reference is live, and its channel
   * - ``buildout_o``
     - build-out b, signed 2^-16 ns
   * - ``eligible_o``
     - eligible channels
