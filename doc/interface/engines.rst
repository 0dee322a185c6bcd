Estimation engines
==================

The PA characterization engine and the predistorter learning engine are not
built in this release. Their windows (APB bases 0x40000 and 0x50000) answer
every access with ``pslverr``.
