Nisyros-DSP
===========

.. toctree::
   :maxdepth: 2

   interface
   registers
   units/nsy_ain
   units/nsy_ddc
   units/nsy_pol
   units/nsy_tr
   units/nsy_eq
   units/nsy_cfe
   units/nsy_cpe
   units/nsy_fsy
   units/nsy_llr
   units/nsy_sup
   units/nsy_csr
   implementation
   verification
   design_review
   known_issues
