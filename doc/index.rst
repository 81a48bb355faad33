Stettler-TM
===========

.. toctree::
   :maxdepth: 2

   interface
   registers
   architecture
   arch/order
   arch/bufmgr
   arch/sched
   arch/pacer
   arch/errmon
   arch/regs
   arch/wheel
   arch/shaper
   implementation
   design_review
   verification
   model_checking
   mutants
