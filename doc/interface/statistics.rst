statistics
==========

To be specified.
