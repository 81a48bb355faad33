Stettler-TM
===========

.. toctree::
   :maxdepth: 2

   interface
   registers
   architecture
   design_review
   verification
   model_checking
