capture
=======

To be specified.
