Polokwane-RX
============

.. toctree::
   :maxdepth: 2

   interface
   waveform
   datapath/in
   datapath/chz
   datapath/acq
   datapath/ctx
   datapath/rot
   datapath/mf
   datapath/tim
   datapath/pil
   datapath/cpi
   datapath/llr
   datapath/out
   verification
   formal
   coverage
   implementation
   design_review
   known_issues
