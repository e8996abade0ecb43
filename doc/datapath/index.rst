=================
Datapath Sections
=================

Every width, rounding and saturation of the datapath is given per unit in
the sections below, in stream order. The Python receiver model is bit-true
to each section.

.. toctree::
   :maxdepth: 1

   input_cond
   p1_detect
   window_ctrl
   fft
   pilot_track
   chan_est
   eq_demap
