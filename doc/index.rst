Mullion-CPU
===========

.. toctree::
   :maxdepth: 1

   design
   interface
   debug
   triggers
   design_review
   protocol_models
   test_plan
   testbench
   formal
   multicore
   fpu_testbench
   reference_simulator
   mutants
   implementation
   known_issues
