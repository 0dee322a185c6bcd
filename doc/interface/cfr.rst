cfr
===

To be specified.
