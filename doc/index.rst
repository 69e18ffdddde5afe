Silverton-PMC
=============

Silverton-PMC is an eight-host, CXL-class pooled-memory controller. Eight host
ports share two request pipelines, a 256-entry tracker, a 16 KB data buffer and
four 256-bit AXI4 memory ports, and the fabric manager assigns capacity to
hosts at run time in 256 MB blocks over APB.

If you integrate or verify the block, start with the Interface specification
and the Register reference. If you review the RTL, start with the Design
description.

.. toctree::
   :maxdepth: 2

   interface
   registers
   design
   coherence_model
   common_modules
   verification
   formal
   flow
   design_review
   known_issues
