=========================
Karratha-RSP Data Path
=========================

The bit-exact arithmetic of each unit is given in its own section. The rounding
and block-exponent rules of Karratha-RSP Interface, section 7, hold
throughout.

.. toctree::
   :numbered:

   units/kr_fft_sdf
   units/kr_ingress
   units/kr_rfft
   units/kr_cube
   units/kr_dfft
   units/kr_cfar
   units/kr_snap
   units/kr_afft
   units/kr_refine
   units/kr_cov
   units/kr_jac
   units/kr_music
   units/kr_ctl
