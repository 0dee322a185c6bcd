=====================================
Tamarisk-DPD interface specification
=====================================

.. sectnum::
   :depth: 3

Tamarisk-DPD linearizes one transmit chain. It applies two-stage crest
factor reduction and a generalized memory polynomial (GMP) predistorter to a
stream of four complex samples per cycle, and adapts the predistorter on chip
by direct learning from an observation receiver. The algorithm follows the
thesis "An FPGA Implementation of Adaptive Linearization of Power Amplifiers"
(Sections 2.2 to 2.4). This document specifies everything that is seen at
the ports and registers. It is the reference from which the transaction-level
model and the tests are written. It describes release 1.2 of the block,
whose ``VERSION`` register reads 0x00010002.

.. include:: interface/ports.rst
.. include:: interface/transmit.rst
.. include:: interface/actuator.rst
.. include:: interface/banks.rst
.. include:: interface/cfr.rst
.. include:: interface/capture.rst
.. include:: interface/align.rst
.. include:: interface/engines.rst
.. include:: interface/supervisor.rst
.. include:: interface/statistics.rst
.. include:: interface/envelope.rst
.. include:: interface/subnyquist.rst
.. include:: interface/registers.rst
