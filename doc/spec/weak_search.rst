Weak-signal search (not built yet)
==================================

The weak-signal search of the large build is not built yet. Its ports are
fixed in the unit boundaries above, and the rules below are fixed now so that
the FFT engine and its arbiter can be made ready for it.

Bit jobs and the double buffer
------------------------------

The search splits each data bit into at most 128 partial sums per hypothesis
and runs 32 zero-padded 128-point transforms on them after the bit ends. The
partial sums of one bit take one half of the FFT memory, and the two halves
are used in turn. A weak job is requested at the start of a bit. When the
previous bit's transforms are still running at that moment, the new bit is
stored in the other half while they run, and the job keeps the memory until
both halves are finished. The next bit is stored this way only if no FLL job
is waiting. Otherwise the weak search releases the memory after the running
transforms, the FLL job is served, and the bits that pass meanwhile are
skipped and counted for the drift shift.

With only the weak search using the engine, no bit is skipped. At SF 2,046 a
bit lasts 2,046 chips, about 54,600 cycles, and the 32 transforms of a bit take
about 28,700 cycles, so the transforms of one bit end well before the next bit
ends.

The FFT engine refuses client writes while a transform runs today. Before the
weak search lands it must accept writes to the half that is not being
transformed, with the bank of each write checked by an assertion.

Test plan
---------

* The weak search alone for a dwell of Q bits: every bit is stored and
  transformed, and none is skipped.
* The weak search with an FLL job waiting at a bit start: the running
  transforms finish, the FLL job is served, the skipped bits are counted, and
  no accumulator ever sees FLL data.
* A client write to the half that is being transformed is flagged by the
  engine's checker.
