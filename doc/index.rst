Okotoks-OFDM receiver
=====================

.. toctree::
   :maxdepth: 2

   overview
   interface
   formats
   units/library
   units/frontend
   units/detect
   units/cfo_coarse
   units/framer
   units/timing
   units/fft
   units/chest
   units/pilot
   units/eq
   units/demap
   units/packer
   units/regs
   verification
   implementation
   design_review
