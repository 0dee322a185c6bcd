engines
=======

To be specified.
