# ============================================================================
# kr_model : reference model of Karratha-RSP
# ============================================================================
"""Bit-exact unit models, the frame-level model and the double-precision
chain. Each unit has its own module, and ``frame.run_frame`` chains them."""
