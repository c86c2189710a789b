============
Known issues
============

Each line names a failing test, a missed target or a feature not yet built,
with its reason. A test listed here still runs in ``make test`` and is
reported, but its failure does not fail the run.

Failing tests
=============

None.

Missed targets
==============

None measured yet.

Not built
=========

None.
