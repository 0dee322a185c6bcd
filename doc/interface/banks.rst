banks
=====

To be specified.
