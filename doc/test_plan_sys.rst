System tests
------------

The system tests drive the small build (``cbm_top`` with one input and two channels) through
its ports only. The testbench ``tb_sys`` (``dv/sys``) holds an APB master, a stream sink with
seeded backpressure, three converter models on the PPS, 10 MHz and programmable outputs,
and two master carriers on one ADC input, built on the transmitter and ADC models. The
carriers carry the same master on bins 3 and 5 with cable delays of 200 and 240 ns, and
either can be given a failing CRC or a wrong index in chosen epochs. The channels use the
loop settings that the loop specification recommends for the symbol rate, a sync threshold
of 1,000 (a correlation of 2,000 soft-symbol LSBs, which the sync word at 20 dB Es/N0
exceeds), a flywheel half-window of 4 and a miss limit of 3. The selector's outlier
threshold is 100 ns, because single-epoch ToAs scatter by a few ns at 2.5 MBd, and this is
still far below the error of a whole epoch. A test is selected with
``+CASE``, and every test ends with a ``N passed, N failed`` line and a non-zero exit on any
failure, a protocol fault or its cycle watchdog.

Local time model
^^^^^^^^^^^^^^^^

The testbench keeps its own copy of local time in units of 2^-48 ns and advances it by the
increment it expects (nominal plus the preloaded frequency word). After reset and after each
software load the copy is moved by a whole number of cycles so that the next 10 MHz edge
falls on its grid, and that number must stay within 16 cycles. The rest of the edge's
distance from the grid must be below two code steps. From then on the converter models
rebuild every edge as cycle time plus code divided by the scale and check it against the
output's grid and the spacing of its neighbours. The code is rounded, so an edge must lie
within half a code step of its grid point and a spacing within one code step of the period.
Edges of the old time scale that leave between a load and its step cycle are not checked.

After a jam the copy is set from a local time read, taken a known number of cycles before
the read ends (measured while the copy is exact), and from the frequency word read back.
Local time less master time is measured the same way, against the carrier model's master
time at the cycle of the read.

Cases
^^^^^

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``sys_agents``
     - the three agents against small behavioural peers
     - byte strobes, wait states and PSLVERR; records under 40% ready; a 3.0029 ns edge period
       at a 3.0015 ns increment gives saturated codes, and a wrapped code is caught
   * - ``sys_outputs``
     - reset, APB access in the first cycle after the synchronized release, software load
       10 us before a second
     - ID and reset values; all three outputs strobe with code 0 at the start of local time;
       10 MHz and programmable edges on their grids; twelve local time reads increase and stay
       within 8 cycles of the model; exactly one PPS edge at the loaded second; TIME_VALID low
   * - ``sys_saturation``
     - frequency word preloaded to 3e-5 ns per cycle (10 ppm), local time loaded so that the
       next second falls 3 + 1.5e-5 ns into its cycle
     - the frequency word follows the preload; all three outputs give 0xFFFF at that second;
       edges keep their grid; the saturated edge lies within one code step of the second
   * - ``sys_rollover_commit``
     - epoch period 50 us; nine loads 20 us before a second, a commit armed, and a shadow
       write of the programmable period whose last edge falls 3 cycles before to 5 cycles
       after the PPS strobe
     - the PPS strobe at the predicted cycle; the shadow keeps the value; the active value is
       the old or the new one; one boundary between writes that land and writes that wait,
       placed where the register specification puts the commit edge when the epoch tick is
       high in the PPS strobe's cycle at a rollover; the next commit takes
       the value; the programmable output stays on its old grid, or falls silent until the
       next second when its period changed
   * - ``sys_resets``
     - channelizer and both channels running on a 5 MBd signal; each soft reset alone, then
       the global reset asserted between edges
     - an ID read right after each soft reset with no wait state; the 10 MHz output runs on
       through every soft reset; configuration kept; after the global reset an access in the
       first cycle after the synchronized release, reset values, local time restarted
   * - ``sys_random_init``
     - ``sys_outputs`` from the simulator's random two-state start of ``cbm_top``
     - as ``sys_outputs``
   * - ``sys_jam``
     - 2.5 MBd, 2,500-symbol epochs (1,000 per second), master epochs from index 990; the loop
       is enabled between the markers of epochs 998 and 999; a commit is armed at every
       epoch tick until the jam
     - both channels locked by epoch 998; the jam on the pair 998 and 999; the last armed
       commit not applied before the second and applied at it; no edge from the jam to the
       next whole second, where all three outputs resume with one code; TIME_VALID in the
       cycle after that PPS strobe; reference on channel 0; local time within 10 us of the
       master; no outlier, index mismatch or CRC error on either channel; every valid ToA
       on the local time scale in force when its record arrives
   * - ``sys_switch``
     - 5 MBd, 250-symbol epochs (20,000 per second), master 1 ppm fast and preloaded as the
       settled frequency; jam at the start-of-second epoch; carrier 0 stopped 40 us into
       epoch 17, after its last CRC symbol; a wrong index on carrier 1 in epoch 28
     - jam; tracking channel 0; holdover within two epochs; reference lost,
       holdover and switch flagged; tracking channel 1; local time less master time moves
       by at most 2 ns between the four epochs before the loss and the four after the
       switch; the wrong index counted once and the reference kept
   * - ``sys_crc_bad``
     - 5 MBd, 250-symbol epochs, master at the nominal rate, the second cable's extra delay
       taken out by channel 1's group delay register; jam at the start-of-second epoch;
       carrier 0 fails three CRCs in four from epoch 12 to 35
     - exactly one switch, to channel 1, which stays the reference to epoch 39; channel 0
       counts every failed CRC, channel 1 none
   * - ``sys_reset_stream``
     - 5 MBd, 250-symbol epochs; records held back for two epochs before each soft reset, then
       TREADY high; then the global reset with records waiting
     - records flowing by epoch 8; a beat transfers in the first cycle after each soft reset
       and the waiting records arrive whole; both channels locked again within six epochs;
       no record left after the global reset

Carrier loss
^^^^^^^^^^^^

A carrier that stops before the last CRC symbol of an epoch gives a record that fails its
CRC. That makes the reference ineligible, and the selector switches to the other channel at
once, without holdover. ``sys_switch`` therefore stops the carrier after the CRC, so that
the lock loss takes the reference away and the loop holds over until the other channel's
next marker.

Index wrap after the jam
^^^^^^^^^^^^^^^^^^^^^^^^

At more than 1,024 epochs per second n is known before the jam only at the start-of-second
epoch, so the first jam falls at a second, and the first index wrap comes 1,024 epochs
later (51.2 ms at 20,000 epochs per second, 102.4 ms at 10,000). ``sys_index_wrap_20k`` and
``sys_index_wrap_10k`` run 250-symbol epochs at 5 and 2.5 MBd from the jam across that wrap.
Both channels must record every epoch with consecutive indexes through 1023 and 0, count no
index mismatch or outlier, keep channel 0 as the reference without a switch, loss or
holdover, and hold local time less master time within 10 ns of its value after the jam.
TIME_VALID rises one second after the jam, beyond the budget, so the wrap is run after the
jam and before TIME_VALID. The selector takes n from local time from the jam on, so the
rule under test is the same.

Cycle budget
^^^^^^^^^^^^

Cycles are simulated cycles of ``clk_i`` as each test prints them. The wall time is one run
of ``make test-<name>`` with the ten system tests running side by side on the small build.

.. list-table::
   :header-rows: 1

   * - Test
     - Epochs
     - Cycles
     - Wall time (s)
   * - ``sys_agents``
     - none
     - 15 k
     - 0
   * - ``sys_outputs``
     - none
     - 22,643
     - 8
   * - ``sys_saturation``
     - none
     - 28,075
     - 12
   * - ``sys_rollover_commit``
     - 20 ticks of 50 us
     - 247,945
     - 12
   * - ``sys_resets``
     - 2 of 50 us
     - 39,868
     - 11
   * - ``sys_random_init``
     - none
     - 22,643
     - 7
   * - ``sys_jam``
     - 14 of 1 ms
     - 4,400,092
     - 48
   * - ``sys_switch``
     - 31 of 50 us
     - 516,756
     - 19
   * - ``sys_crc_bad``
     - 40 of 50 us
     - 665,076
     - 23
   * - ``sys_reset_stream``
     - 42 of 50 us
     - 701,928
     - 22
   * - ``sys_index_wrap_20k``
     - 1,036 of 50 us
     - 17,266,757
     - 91 (alone)
   * - ``sys_index_wrap_10k``
     - 1,036 of 100 us
     - 34,533,423
     - 194 (alone)
