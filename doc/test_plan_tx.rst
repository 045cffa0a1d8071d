Transmit tests
--------------

The transmit tests drive ``cbm_tx`` alone through its ports and compare its DAC bus and its
transmit records with a double-precision transmitter that is given the same configuration,
the same local time and the same epoch ticks. The testbench ``tb_tx_unit`` (``dv/tx``) plays the
time side and the register block: it advances local time every cycle by an increment set from
a rate offset in ppm, raises an epoch tick with the boundary's second, nanosecond and number
in the cycle whose interval holds the boundary, counts the frame phase, applies time steps
with ``stepped_i`` and ``jam_count_i``, changes ``cfg_i`` in the cycle after a tick as a
commit does, and reaches the pulse table through ``ram_req_i``. A test is selected with
``+CASE`` and ends with a ``N passed, N failed`` line and a non-zero exit on any failure or
on its cycle watchdog.

Model
^^^^^

The model (``dv/common/cbm_tx_ref.sv``) follows the transmitter specification in double
precision. At each tick with ``enable`` set it latches the frame named by the next tick: the
timecode of that tick, the on-time point a = tick + clamped offset in 2^-16 ns, the
symbol period, the clamped epoch length and the jam count, and it builds the frame's symbols
from the signal format. Its baseband s(t) sums every symbol of every latched frame, each on
its own center a + k T, with the root-raised-cosine evaluated from its formula under the Hann
taper over 8 symbols. The ideal DAC value of cycle m is

    V_m = gain / 2^14 x 1024 x s(tau_m) x cos(2 pi theta_m / 2^32),

with tau_m the local time of the cycle 108 cycles earlier (``TxPinDelay``), theta_m the
carrier accumulator 8 cycles earlier (``TxCarrierDelay``) and the gain of 8 cycles earlier.
The bench takes these latencies from the specification's table, not from the RTL's
package. The testbench keeps the accumulator itself: it
is zero in the first cycle after reset release and after a soft reset and adds the
``tune`` of ``cfg_i`` in every cycle. A time step or a soft reset drops every latched frame.
The model also gives the transmit record of each frame and the pulse table words, which the
testbench computes from the table formula of the specification and writes through the RAM
port before the transmitter is enabled.

Per-cycle checks
^^^^^^^^^^^^^^^^

In every cycle the testbench checks:

- every transmit record against the model's next one (timecode, on-time point and jam
  count), in order, no record for a frame dropped before its symbol 0 entered the shaper
  or latched while two frames wait, and a record exactly 2 cycles after the sample at which
  its symbol 0 enters (the first at or after its center less 4 T, and after the previous
  frame's last symbol);
- ``dac_data_o`` mid-scale whenever ``tx_on_o`` is low, and mid-scale with ``tx_on_o`` low
  in the cycle after a time step or a soft reset;
- ``tx_on_o`` high while tau_m lies inside a frame's span (first pulse start to last pulse
  end) by more than 72 cycles, and low while it lies outside every span by more than 72
  cycles, which covers the reach of the interpolator's nine taps;
- ``state_o`` bit 1 equal to ``tx_on_o`` and bit 2 only with ``enable`` clear and bits 0
  and 1 clear;
- the DAC code equal to the unrounded level of ``cbm_tx_mix`` (its register ``level_q``, read by a
  bound probe) of the previous cycle, rounded half up and saturated, while ``tx_on_o`` is
  high;
- each saturated sample paired in order with one ``saturation_o`` pulse at a fixed lag.

Waveform targets
^^^^^^^^^^^^^^^^

The bench dumps, for every cycle of a case, tau_m, V_m, dV_m/dtau, the unrounded level,
the DAC code less mid-scale, ``tx_on_o`` and the ideal cosine, and it lists every latched
frame and every stop. ``dv/tx/tx_wave_check.py`` (NumPy and SciPy) splits the dump into the
runs of ``tx_on_o`` between stops and, in each run of at least 20,000 cycles:

- takes the added error, level less V_m, through a four-term Blackman-Harris window and
  sums its power within (1 + a) / (2 T) of the carrier at both signs of frequency; the
  target is 12 dB below (1/12) x ((1 + a) / T) / (fs / 2) square codes; the carrier is the
  power-weighted mean frequency of V_m in the bin that holds most of its power;
- takes the error of the codes, code less V_m, and sums its power in each of the 32 bins of
  fs / 32 centered on multiples of fs / 32; every bin other than the carrier's and its
  mirror must lie 60 dB below the power of V_m in the carrier's bin.

No mean, offset or scale is taken out of either error. In every run the level of each
cycle must also lie within 0.5 codes of V_m. This is not a target of the specification but
a check of the pipeline: a sample formed from a missing, late or stale symbol is tens of
codes off, while the largest error seen in a passing run is below 0.1 code.

The on-time point of every frame that lies whole in the dump is measured by correlation with
the ideal waveform: with e = level - V_m over the frame's symbols, the delay is
delta = -sum(e dV/dtau) / sum((dV/dtau)^2), the least-squares shift of the ideal that best
matches the output. A frame passes with abs(delta) below 100 ps. A run of the bench with
the pin delay taken one cycle short measured +3,000 ps on every frame and an added error of
+49.6 dB, and failed. The same frame is decoded
by a double-precision coherent receiver: the codes are multiplied by the ideal cosine,
filtered with the root-raised-cosine, sampled at each symbol's scheduled center and decided,
and every symbol must equal the frame's symbol from the signal format, the CRC must hold,
and the timecode must carry the second and index of the frame's own tick.

Cases
^^^^^

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``tx_unit_wave_1m25_a25``, ``tx_unit_wave_1m25_a35``
     - 1.25 MBd, 250-symbol epochs, roll-off 0.25 and 0.35, bins 3 and 11, local time at
       +5 and -5 ppm, three frames after the enable
     - waveform targets, decode and on-time point of every whole frame
   * - ``tx_unit_wave_2m5_a25``, ``tx_unit_wave_2m5_a35``
     - 2.5 MBd, bins 15 and 3, -5 and +5 ppm, six frames
     - as above
   * - ``tx_unit_wave_5m_a25``, ``tx_unit_wave_5m_a35``
     - 5 MBd, bins 11 and 15, 0 and +2 ppm, twelve frames
     - as above
   * - ``tx_unit_offset_zero``, ``tx_unit_offset_neg``, ``tx_unit_offset_pos``
     - 1.25 MBd, 250-symbol epochs, offsets 0, -P/2 + 2^-16 ns and P/2 - 2^-16 ns; a jam of
       +12.345679 ms in the middle of the third frame and one of -7.000001 ms within 300 ns
       before a tick
     - the first frame after the enable and after each jam is whole and named by its tick,
       nothing is sent in the jam's next cycle, no burst follows, frames dropped before
       their symbol 0 give no record; targets in each run between stops
   * - ``tx_unit_rule``
     - symbol periods 1 ns long and 1 ns short of L x T = P, with ``recip`` set from each,
       then an epoch length of 100
     - every frame is L symbols long with its symbol 0 on its own on-time point (decode and
       on-time point with the 12 symbols at each frame edge left out), an epoch length of
       100 acts as 250, and each level lies within 0.5 codes of the ideal away from the
       frame edges
   * - ``tx_unit_offset_clamp``
     - at 2.5 MBd, offsets of -P/2, -P, +P and +P/2, in that order so that no frame overlaps
       the one before it
     - records carry the on-time points at -P/2 + 2^-16 ns and P/2 - 2^-16 ns, frames decode
       at those points, and the waveform targets hold
   * - ``tx_unit_disable``
     - a disable committed at a tick while sending, at 5 MBd
     - the frame latched at that tick is sent whole and no later frame; table writes and
       reads refused with ``err`` and ``rdata`` zero while sending, after the commit, while
       the last frame is latched, while it is sent and while its tails leave the
       interpolator; served once idle; addresses 512 and 4095 refused when idle; the table
       unchanged
   * - ``tx_unit_soft_reset``
     - a soft reset in the middle of a frame; one followed in the next cycle by a commit of
       a new gain and carrier with a table read; one followed in the next cycle by a
       disable with a table write
     - mid-scale and ``tx_on_o`` low in the next cycle, frames resume at the next tick with
       the accumulator from zero, the read refused while enabled, the write served once the
       disable leaves the transmitter idle
   * - ``tx_unit_saturation``
     - a flat pulse of 0.97 in every table word at a gain of 0xFFFF, 5 MBd
     - more than 100 saturated samples, each with one ``saturation_o`` pulse
   * - ``tx_unit_live``
     - at 2.5 MBd, a commit of a gain of 0x2A00, a carrier six bins up and new reference ID,
       leap and status while sending, then a gain of 1.0 and a carrier of 0x1234_5679, off
       the bin centers
     - the gain's 8-cycle and the carrier's 0-cycle latencies through the 0.5-code bound on
       every level, records with the new fields from the frame of the tick after the commit,
       and every frame decoded; the targets are taken at the carrier with most power in the
       run
   * - ``tx_unit_queue``
     - an epoch length of 16,383, which acts as 10,000, in 50 us epochs, so that each frame
       lasts 40 epochs
     - the third and later frames latched while two wait are dropped with no record, and a
       soft reset ends the frame being sent
   * - ``tx_unit_steps``
     - at 5 MBd, a jam right after a tick, a disable with a jam while the last frame's tails
       leave, a jam while idle, a new enable, and a disable followed at the next tick by an
       enable
     - the frame latched at the tick before the first jam gives no record, the tails stop at
       the second jam, the transmitter stays idle across the third, and frames resume after
       one silent epoch; waveform targets in the runs long enough to measure
   * - ``tx_unit_reset_edge``
     - a loaded table, then the block reset low over a single rising edge while idle
     - no assertion fires, the DAC bus is mid-scale and the transmitter idle afterwards, and
       every table word reads back

Status
^^^^^^

Every unit test was run with ``make test-NAME`` on the transmitter as merged, and all pass.
One failure was found on an earlier state of the transmitter and has since been corrected in
the design.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Expected
     - Seen
   * - ``tx_unit_offset_clamp``
     - ``offset`` of -P, +P, +P/2 and -P/2 at 2.5 MBd
     - on-time points at tick - P/2 + 2^-16 ns and tick + P/2 - 2^-16 ns
     - tick - P/2 - 2^-16 ns and tick + P/2 + 2^-16 ns in the records, outside half an
       epoch

.. list-table:: Waveform targets (limits -12 dB and -60 dB)
   :header-rows: 1

   * - Test
     - Added in-band error
     - Worst other bin
     - Worst on-time error
     - Frames decoded
   * - ``tx_unit_wave_1m25_a25``
     - -20.9 dB
     - -78.5 dB
     - 0.18 ps
     - 2
   * - ``tx_unit_wave_1m25_a35``
     - -20.0 dB
     - -79.2 dB
     - 0.08 ps
     - 2
   * - ``tx_unit_wave_2m5_a25``
     - -22.1 dB
     - -79.5 dB
     - 0.19 ps
     - 5
   * - ``tx_unit_wave_2m5_a35``
     - -22.2 dB
     - -79.4 dB
     - 0.16 ps
     - 5
   * - ``tx_unit_wave_5m_a25``
     - -22.9 dB
     - -79.6 dB
     - 0.06 ps
     - 11
   * - ``tx_unit_wave_5m_a35``
     - -22.2 dB
     - -79.5 dB
     - 0.11 ps
     - 11
   * - ``tx_unit_offset_zero``
     - -19.8 dB to -20.7 dB
     - -78.6 dB
     - 0.31 ps
     - 5
   * - ``tx_unit_offset_neg``
     - -19.9 dB to -20.8 dB
     - -78.3 dB
     - 0.29 ps
     - 5
   * - ``tx_unit_offset_pos``
     - -20.1 dB to -20.7 dB
     - -78.4 dB
     - 0.32 ps
     - 5

The largest error of any one level in these runs is 0.08 codes. The worst other bin is set
by the DAC's own rounding, whose (1/12) / 32 square codes per bin lie about 79 dB below the
carrier at a gain of 1.0. In the offset tests the first frame after
the enable and after each jam decodes whole with the timecode of its own tick, and so does
every later frame.

The transmitter's lines and branches were measured with ``dv/coverage/run_coverage.py``
on the unit runs of ``dv/coverage/runs.txt``:

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Branches
   * - ``rtl/tx/cbm_tx_frame.sv``
     - 209 of 218 (95.9 %)
     - 38 of 42 (90.5 %)
   * - ``rtl/tx/cbm_tx_shape.sv``
     - 233 of 234 (99.6 %)
     - 48 of 48 (100 %)
   * - ``rtl/tx/cbm_tx_interp.sv``
     - 54 of 54 (100 %)
     - 8 of 8 (100 %)
   * - ``rtl/tx/cbm_tx_mix.sv``
     - 43 of 46 (93.5 %)
     - 8 of 8 (100 %)

The runs were ``tx_unit_wave_5m_a25``, ``tx_unit_offset_zero``, ``tx_unit_offset_neg``,
``tx_unit_rule``, ``tx_unit_disable``, ``tx_unit_soft_reset``, ``tx_unit_saturation``,
``tx_unit_offset_clamp``, ``tx_unit_queue``, ``tx_unit_steps`` and ``tx_unit_live``
(``--only`` with those names). ``cbm_tx.sv`` only connects the four stages and shows no
line or branch of its own. Both cover points of the framer and of the shaper are hit.

Weaknesses
""""""""""

With the table of either roll-off the largest baseband is about 1.5, so even a gain of
0xFFFF (4.0) stays below full scale and never saturates. ``tx_unit_saturation`` therefore
loads a flat pulse. A soft reset in the very cycle of an epoch tick is not tested, because
the specification does not say whether the frame of that tick is latched.
