ADC stimulus
============

The testbench feeds each receive channel from a seeded generator in the C
reference model (``dv/model/gb_rx_stim.c``). It produces the 10-bit two's
complement samples that the ADC would deliver for a 140 MHz IF sampled at
81.92 Msps. The IF lands at 23.84 MHz after sampling and is spectrally
inverted, so a positive carrier Doppler lowers the aliased frequency. The
generator computes every sample directly from time, so it can be restarted at
any sample index with the same seed and give the same stream.

Signal
------

Sample *n* is taken at time t = n / fs with fs = 81.92 MHz. The noise-free
value is

.. math::

   x(n) = a \, d(n) \, c(n) \cos\bigl(2\pi \phi(n)\bigr)

where the carrier phase in cycles is

.. math::

   \phi(n) = \frac{875 n}{512} + \phi_0 + f_d t + \tfrac{1}{2} \dot f_d t^2 .

The term 875n/512 is the 140 MHz IF in cycles per sample and is evaluated
exactly modulo one. The code phase in chips is

.. math::

   p(n) = p_0 + R_c t + \frac{R_c}{f_{RF}} \bigl(f_d t + \tfrac{1}{2} \dot f_d t^2\bigr)

with R_c = 3.069 Mcps and f_RF the RF carrier (2.2 GHz unless the test sets
another). Code Doppler therefore always matches carrier Doppler. The chip in
force is k = floor(p(n)), counted without wrapping, and the code value is
c(n) = +1 for a code bit of 0 and -1 for a code bit of 1, taking bit
k mod 1023 of the Gold code.

The Gold code comes from the two 10-stage registers programmed with the same
taps and initial states as the channel (reset values: G1 taps 0x204, G2 taps
0x3A6, both initial states all ones). Its output stage and chip order follow
the code generator of the tracking channel.

Data symbols come from a caller's list of +1 and -1 values. Symbol
boundaries fall on chip boundaries. With spreading factor SF and first
transition at chip m0 (0 to SF-1), chip k carries list entry
floor((k - m0) / SF) + 1, taken modulo the list length. Chips before m0 carry
entry 0. An empty list sends +1 throughout.

Noise and scaling
-----------------

The chip SNR is the SNR per complex baseband sample at fs. The ratio of chip
energy to noise density is then

.. math::

   E_c/N_0 = \mathrm{SNR_{chip}} + 10\log_{10}(f_s/R_c) = \mathrm{SNR_{chip}} + 14.26\ \mathrm{dB},

so a chip SNR of -18 dB is a C/N0 of 61.1 dB-Hz. The real ADC samples carry
half the complex signal power, so white Gaussian noise is added to the real
samples at a per-sample SNR of chip SNR + 3.01 dB:

.. math::

   \frac{a^2/2}{\sigma^2} = 10^{(\mathrm{SNR_{chip}} + 3.01)/10} .

The amplitude rule fixes the total RMS of signal plus noise,
sqrt(a^2/2 + sigma^2), at a quarter of full scale (127.75 LSB), so Gaussian
noise reaches full scale at about four standard deviations and fewer than one
sample in 10,000 clips. Each value is rounded to the nearest integer and then
saturated to -512 and +511. It never wraps. The generator counts clipped
samples. A chip SNR above 90 dB gives a noise-free signal with the same RMS,
and a noise-only mode sets a to zero.

The noise comes from xoshiro256** seeded through splitmix64, turned into
Gaussian values by the Box-Muller method. A run is fixed by its seed and
settings.

Settings
--------

============================  ==============================================
setting                       meaning
============================  ==============================================
seed                          64-bit noise seed
chip SNR                      dB, as defined above
carrier Doppler f_d           Hz at sample 0
Doppler rate                  Hz/s
carrier phase phi_0           cycles at sample 0
code phase p_0                chips at sample 0, chip index and fraction
SF, m0                        chips per symbol, first transition chip
code taps and initial states  packed as in the CODE_TAPS and CODE_INIT registers
RF carrier                    Hz, for code Doppler
============================  ==============================================

Testbench interface
-------------------

The generator is reached over DPI.

==============================  ==============================================
function                        result
==============================  ==============================================
``gb_stim_new``                 handle for a new generator with the settings
``gb_stim_push_symbol``         appends one data symbol (+1 or -1)
``gb_stim_random_symbols``      appends seeded random symbols
``gb_stim_signal_off``          noise only
``gb_stim_next_sample``         next 10-bit sample as an integer
``gb_stim_true_code_phase``     code phase of the last sample, 0 to 1023 chips
``gb_stim_true_symbol_phase``   position of the last sample in its data symbol,
                                0 to SF chips from the symbol's first chip
``gb_stim_true_doppler``        carrier Doppler of the last sample, Hz
``gb_stim_clip_count``          samples saturated so far
``gb_stim_delete``              frees the handle
==============================  ==============================================

Symbols must be pushed before the first sample is taken.
