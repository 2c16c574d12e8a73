Cassiar-LSU documentation
=========================

Cassiar-LSU is the load-store subsystem of an eight-wide out-of-order RV64
core. Start with the interface specification if you integrate or verify the
block, and with the design if you work on its RTL.

* `Interface specification <interface.rst>`_: ports, transactions, L2
  contract, registers and reset
* `Design <design.rst>`_: slice pipeline, store buffers, replay, drain,
  ordering and targets
* `Unit boundaries <units.rst>`_: signal-level contract between the units
* `Design review <design_review.rst>`_: faults found in the plan, their fixes
  and the tests that cover them
* `Protocol models <models.rst>`_: the model-checked L2 and ordering
  protocols
* `Test plan <testplan.rst>`_: tests, cover points and the targets they
  measure
