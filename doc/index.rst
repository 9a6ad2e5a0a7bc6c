Rotuma-OFA
==========

Rotuma-OFA computes dense Horn-Schunck optical flow in hardware. These chapters
specify the block for its users, designers and verifiers.

.. toctree::
   :maxdepth: 2

   interface
   datapath
   microarchitecture
   design_review
   verification
