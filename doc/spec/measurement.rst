Measurement latch
=================

The measurement latch is not built yet. Its record format is given in the
interface section above.
