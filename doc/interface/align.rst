align
=====

To be specified.
