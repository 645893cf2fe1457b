Single-event upsets (not handled yet)
=====================================

The block is meant for a radiation-tolerant transponder, but no register,
state machine or memory is protected against upsets yet. This section lists
the state whose upset persists, so that the protection can be chosen, placed
in the area budget and tested by fault injection.

An upset of a datapath register or of a sample in flight passes with the data
and is corrected by the loops, the decoder or the CRC. The state below is not
refreshed by the data, so an upset stays until software or a reset repairs it.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - state
     - effect of one upset
     - intended protection
   * - configuration registers (code taps and initial states, rate
       registers, ring bases and sizes, interrupt enables)
     - a wrong code makes every search fail, so the channel cycles between
       FREQ_ACQ and CODE_SEARCH, and a wrong ring base writes frames to the
       wrong memory
     - triplication with voting, or parity with an interrupt so that
       software rewrites the register
   * - sequencer states, arbiter grants and owner flags
     - an illegal state or a grant that never ends can stop a channel or a
       shared engine
     - triplication, and a legal-state check that returns the unit to IDLE
   * - code generator LFSRs and the code NCO
     - the local code or its epoch is wrong until the next code epoch
       reloads the generator
     - reloaded at every epoch today; the epoch counter needs triplication
   * - frame buffer, traceback and FFT memories
     - a stored frame or a transform is wrong; a frame fails its CRC
     - parity or correction on the frame buffer, and scrubbing where the
       memory holds data for longer than a frame
   * - search chain memory and weak-search accumulators
     - one hypothesis is wrong for one pass
     - none needed beyond the next pass

Test plan
---------

A fault-injection test flips one bit of each listed state class at a random
cycle while the chain delivers frames, and checks that the channel recovers
without software within a stated time or that the upset is reported.
