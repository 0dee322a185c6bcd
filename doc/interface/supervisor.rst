supervisor
==========

To be specified.
