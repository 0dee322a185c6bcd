Statistics
==========

The statistics unit is not built in this release. Its window (APB base
0x80000) answers every access with ``pslverr``, and it never raises the
output-power trip.
