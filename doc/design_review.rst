============================
Mamey-DMC Design Review
============================

1. Method
=========

The plan of the block was reviewed before design work by readers who had no
part in it and were given only the requirements and the plan. They worked
concrete cases through it (operations meeting on one state, full queues,
errors and resets in mid-operation) and recomputed its budgets. A second
reading of the plan and the requirements added the cases R1 to R5. Every fault
that could be shown with a failing case is listed below with its fix and the
test or run that covers it. The status column says whether that test or run
exists and passes in this release.

2. Findings
===========

The findings are listed in the table below. Severity is one of data
corruption, device timing violation, hang, refresh deadline miss, performance
or timing closure.

@@TABLE@@
