.. ============================================================================
.. known_issues.rst : known issues, missed targets and missing features
.. ============================================================================

============
Known Issues
============

.. sectnum::

Open Items
==========

Each open item has one row below. A row whose first column names a test lists
a test that fails at present. The test stays in the suite and is reported, but
it does not fail continuous integration.

=====================================  ======================================
Test or item                           Reason
=====================================  ======================================
=====================================  ======================================
