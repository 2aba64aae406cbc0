Rialto-NPU
==========

Neural-network accelerator IP: a 32 x 16 INT8 multiply array with hardware zero-skipping on
bitmap-compressed (BBCSR) weights, a SECDED scratchpad, a descriptor-driven command processor
and an AXI4 manager that carries poison end to end.

.. toctree::
   :maxdepth: 2

   architecture
   formats
   numerics
   dataflow
   attention
   interfaces
   errors
   registers
   integration
   units/common
   units/cp
   units/dma
   units/spm
   units/wsd
   units/bsch
   units/awin
   units/mac
   units/acc
   units/vpp
   units/ras
   verification
   testplan
