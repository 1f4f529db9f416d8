Rurutu-LLC documents
====================

These documents describe the LLC and snoop-filter slice. Start with the
interface specification if you integrate or verify the block.

* `Interface specification <interface.rst>`_ gives the ports, the links, the
  coherence flows, partitioning, migration, errors and reset as they are seen
  from outside the block. It includes the register map.
* `Register map <registers.rst>`_ lists the APB registers on its own.
* `Microarchitecture <microarchitecture.rst>`_ describes the units, the tag
  pipeline's stage contract and the design decisions that the units share.
* `Protocol model <protocol_model.rst>`_ describes the Murphi models of the
  coherence protocol and the pipeline, and what they found.
* `Design review <design_review.rst>`_ lists the faults found in the
  architecture, their fixes and the tests that cover them.
* `Synthesis <synthesis.rst>`_ gives the constraints and the timing and area
  results.
* `Layout <layout.rst>`_ describes how the units are placed and routed and
  gives their timing, DRC and equivalence results.
* `Test plan <testplan.rst>`_ describes the testbench's hypervisor driver
  and what the hypervisor tests check.
* `Mutation check <mutants.rst>`_ lists the one-line RTL faults and the tests
  that catch them.
* `Formal proofs <formal.rst>`_ lists the proofs at the proof size, what each
  one covers and leaves out, and how to run them.
