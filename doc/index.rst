Slope-HN documentation
======================

Slope-HN is a time-predictable coherent home node and shared memory pool
for four CPU clusters and four IO-coherent AXI4 masters.

* `Architecture <architecture.rst>`_ describes the block and how a
  transaction flows through it.
* `Interface <interface.rst>`_ specifies the ports, the cluster protocol,
  the AXI and DRAM behaviour and the registers.
* `Latency bound <latency.rst>`_ derives the worst-case latency of every
  requester.
* `Design review <design_review.rst>`_ lists the faults found in the plan
  and the tests that cover them.
