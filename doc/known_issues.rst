Known issues
============

Every item is a line and a reason. A failing test named here as ``- test ``NAME`` `` is reported by ``make test`` but does not fail it, and a surviving deliberate test bug named as ``- mutant ``ID`` `` does not fail ``make mutants``.

Not built
---------

- The ACL stage (bf_acl) is not built, so ACL fields of every result are permit with count 0, and ACL, range, tuple and default-action records are rejected as malformed.
- The host tables (bf_host) are not built, so IPv4 /32 routes are held in the tree in every build and IPv6 routes longer than /64 are rejected as malformed.
- The update sorter (bf_sort) is not built, so route records are applied in arrival order.

Failing tests
-------------

Deliberate test bugs that survive
---------------------------------

Targets not met
---------------

Weaknesses
----------
