Multipath bench
===============

The multipath bench in ``dv/unit/multipath`` (top ``ml_multipath_tb``) measures the code
error of the engine RTL under one reflection, with the code loop closed from the
engine's own dumps. It contains ``ml_corr`` with ``ml_cgen`` and the bound
``ml_corr_checker``, and it drives the engine port the way the scheduler does. For every
block the bench generates 512 tracking samples, then runs one slot for each of its two
channels over that same block: slot start, context words 0 to 9, the 512 samples,
drain, and the store of words 3 to 9, which the bench keeps as the channel's context.
The latch inputs are tied off, and a capture pulse is an error.

Both channels are configured alike and track the same signal. Channel 0 closes its code
loop on the wide discriminator and channel 1 on the gated one, so each discriminator is
measured in its own loop while both see exactly the same samples.

Signal
------

The source builds the C/A test code from the G1 and G2 taps of ``ml_test_profiles``
(initial states ``0x3FF`` and ``0x155``) with its own Galois registers, apart from the
model's generator, and produces 4-bit I/Q tracking samples at 20.46 Msps. Each sample is
the direct path plus one reflection of half its amplitude, delayed by d chips and in
phase or in antiphase with it, on a common carrier, plus Gaussian noise, rounded and
limited to -7 to 7.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - direct-path amplitude
     - 2.5 levels
   * - noise
     - 1.5 levels rms in I and in Q
   * - carrier
     - 1,234 Hz, wiped by the channel's carrier NCO at the same rate and phase
   * - code Doppler
     - 0 or 2.5 chips/s
   * - code phase resolution
     - 2^-24 of a sample, so zero Doppler is exact
   * - front-end filter
     - each ray averaged over the sample interval

The averaging stands in for the front-end filter. Without it a sample taken next to a
chip edge shows only which side of the edge it fell on, and at zero code Doppler the
edges keep their place between samples for the whole run. The loops then settle up to
half a sample (0.025 chip) away from the true delay, and no replica dither can remove
that, because the position of the edge is not in the samples. We measured 0.0156 chip
on both discriminators with no reflection at a sub-sample offset of 0.17 sample
(``+filter=0 +reflection=0``).

Correlators and discriminators
------------------------------

Every channel runs the C/A profile with a 1 ms dump period, dither shift 4 and a gate
half width g of 13/256 chip (0.051 chip). Dither shift 4 draws eight values from -7/256
to 7/256 chip in steps of 2/256 chip, which covers about one sample (12.8/256 chip).

.. list-table::
   :header-rows: 1

   * - Correlator
     - Kind
     - Offset (1/256 chip)
     - Use
   * - 0
     - point
     - -128
     - wide, late
   * - 1
     - point
     - 0
     - prompt
   * - 2
     - point
     - 128
     - wide, early
   * - 3
     - gated
     - 0
     - gate centred on the replica edge
   * - 4, 5
     - gated
     - -2g, 2g
     - gates beside the centred one (``+gated=flanks``)
   * - 6, 7
     - point
     - -g, g
     - narrow pair, not used by the loops

A negative offset reads the replica at an earlier code phase, so correlator 0 is the
late one. The code error e is the replica phase minus the direct-path phase, in chips.
Both discriminators are scaled so that they read e on the ideal correlation triangle.

- Wide: ``e = 0.5 (|L| - |E|) / (|L| + |E|)`` from the envelopes of correlators 0 and 2.
- Gated: ``e = -0.5 Re(G conj(P)) / |P|^2``, with G the centred gate and P the prompt.

With ``+gated=flanks`` the gated loop uses G minus half the sum of correlators 4 and 5.
A reflection that stays constant across the three gates then cancels, so only delays
near 0 and near one chip leave an error. The acceptance figure uses the centred gate.

Code loop
---------

Each loop is a first-order, carrier-aided DLL with a noise bandwidth of 20 Hz. The code
rate is the direct-path rate (the aid) less 4 Bn times the latest estimate. After every
dump the bench writes the carrier rate, the code rate and an effective block eight blocks
after the dump's epoch block into the pending lanes 9 to 11 and raises the channel's
pending bit, as the loop processor's NCO command would. The bench clears the bit when
``eng_promoted`` pulses. The first dump after activation is partial and is not used.

Both channels are set up by the model's INIT, as the slew engine would do it, and start
aligned with the direct path. The sweep runs the delays in
ascending order, first in phase and then in antiphase, without restarting the loops.
At each delay the loops settle for 50 ms (four time constants), then the code error is
averaged over 40 ms. The short tests in CI settle for 40 ms and average over 20 ms. The error is taken after every slot from the stored chip count and
code fraction, which hold the phase of the next block's first sample, against the
direct-path phase of the same sample.

The test fails when any of these checks fails.

- The gated peak exceeds 1.25 times one tenth of the wide peak, taking the largest
  magnitude of the mean error over every delay and both phases.
- A dump has the late, replaced or overrun flag or a gap count, two dumps of a channel
  are more than 41 blocks apart, or a delay point gets too few dumps.
- An update would replace a pending one.
- Either loop reaches 0.5 chip of error, ``eng_drained`` does not rise, dump beats come
  out of order, or the checker fires.

Results
-------

We measured both peaks with the full sweep at zero code Doppler and at 2.5 chips/s,
and with the short sweep in CI. ``mp_full_flanks`` repeats the zero-Doppler sweep with
the flanks discriminator. The limit is 1.25 times one tenth of the wide peak of the
same run. Every run passes, and the margin is thinnest at zero Doppler.

.. list-table::
   :header-rows: 1

   * - Test
     - Code Doppler (chips/s)
     - Wide peak (chip)
     - Gated peak (chip)
     - Limit (chip)
     - Gated over wide
   * - ``mp_full_zero_doppler``
     - 0
     - 0.2392 (0.75, in phase)
     - 0.0289 (0.50, in phase)
     - 0.0299
     - 0.121
   * - ``mp_full_doppler``
     - 2.5
     - 0.2437 (0.75, in phase)
     - 0.0275 (0.45, in phase)
     - 0.0305
     - 0.113
   * - ``mp_zero_doppler``
     - 0
     - 0.2373 (0.25, antiphase)
     - 0.0290 (0.75, in phase)
     - 0.0297
     - 0.122
   * - ``mp_doppler``
     - 2.5
     - 0.2395 (0.25, antiphase)
     - 0.0276 (0.75, antiphase)
     - 0.0299
     - 0.115
   * - ``mp_full_flanks``
     - 0
     - 0.2392 (0.75, in phase)
     - 0.0223 (0.03, antiphase)
     - 0.0299
     - 0.093

The wide curve peaks close to the ideal 0.25 chip, at 0.75 chip in phase and 0.25 chip
in antiphase, and reaches zero only at 1.5 chip. The centred gate behaves like a narrow
pair of spacing 2g. Its error rises over the first 0.1 chip to a plateau of 0.027 to
0.029 chip that lasts to 0.9 chip in both phases, against 0.025 chip (the reflection
amplitude times g) for an ideal signal, and it falls to the residual between 0.95 and
1.08 chip. The flanks discriminator stays at the residual from 0.2 to 0.85 chip and
beyond 1.2 chip, and its error is largest below 0.15 chip.

At zero code Doppler the gated loop keeps a residual error of +0.0024 chip beyond 1.1
chip, where the reflection no longer reaches it, and both loops read about +0.003 chip
at a delay of 0. With Doppler the same residual is below 0.0003 chip.
We attribute it to the dither, whose eight values cover 16/256 chip (1.25 samples)
rather than a whole number of samples, so the sample staircase is not averaged out
exactly. This residual is included in the figures and uses most of the margin at zero
Doppler.

Two short runs at zero Doppler show what the figure depends on.

- With dither shift 0 (``+dither=0`` on the ``mp_zero_doppler`` settings) both loops
  sit about 0.016 chip ahead, and the gated peak is 0.0410 chip against a limit of
  0.0302 chip. The dither is therefore needed, as the design review expected.
- Without the sample averaging (``mp_unfiltered``, listed as known) the gated peak is
  0.0403 chip against a limit of 0.0330 chip. The replica dither cannot recover an edge
  position that the samples do not hold, so the figure also relies on the front-end
  filter.

Running
-------

The short tests are in ``dv/tests/tests.list`` and take about a minute each. The full
sweep prints both curves, one line per delay and phase, and the two peaks. Each full
sweep takes about 30 minutes::

   TEST_LIST=dv/tests/multipath_long.list TEST_TIMEOUT=3600 scripts/run_tests.sh

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Default
     - Meaning
   * - ``+sweep``
     - ``short``
     - ``short`` (0.05, 0.25 and 0.75 chip) or ``full`` (0 to 1.5 chip in 0.05 chip
       steps, 0.01 chip steps up to 0.12 chip and from 0.97 to 1.08 chip)
   * - ``+delay``
     - none
     - one delay in hundredths of a chip instead of the sweep
   * - ``+doppler``
     - 0
     - code Doppler, chips/s
   * - ``+gated``
     - ``centre``
     - ``centre`` or ``flanks``
   * - ``+settle_ms``, ``+average_ms``
     - 50, 40
     - settling and averaging time at each delay
   * - ``+bandwidth``
     - 20
     - loop noise bandwidth, Hz
   * - ``+dither``, ``+gate``
     - 4, 13
     - dither shift and gate half width
   * - ``+reflection``, ``+noise``, ``+carrier``, ``+filter``
     - 0.5, 1.5, 1234, 1
     - reflection amplitude, noise rms, carrier in Hz, sample-interval averaging

Not run
-------

- The flanks discriminator with code Doppler.
- Other reflection amplitudes, noise levels and carrier offsets, and a reflection with
  a carrier of its own.
- The L2C and L5 profiles, where a chip is 20 and 2 samples long.
- Dither shifts other than 0 and 4, and a second-order loop.
- The front-end chain itself. The bench feeds the engine directly, and the sample
  averaging stands in for the filters.
- The loop runs in the bench in real arithmetic, not on ``ml_loop``, and the dumps are
  not compared with the engine model here. The engine tests do that.
