Return link
===========

The return-link modulator is not built yet. Its registers are given in the
interface section above.
