.. =============================================================================
.. known_issues.rst : open defects, missed targets and unbuilt features
.. =============================================================================

=============================
Sutherlin-GBDT Known Issues
=============================

This is the one list of what does not work yet. Each row gives the item and its reason.
A test named here as ``test:<name>`` is run by ``make test`` and reported as a known
failure, so it does not fail the run.

+------+----------------------------------------------+----------------------------------------------+
| ID   | Item                                         | Reason                                       |
+======+==============================================+==============================================+
