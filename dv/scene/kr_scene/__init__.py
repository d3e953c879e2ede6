# ============================================================================
# kr_scene : radar frame generator for Karratha-RSP tests
# ============================================================================
"""Makes frames of point targets, noise, DC offsets and interference, and
turns them into AXI4-Stream beats, a descriptor, tuning values and RAM
images. See ``kr_scene.scene.make_scene``.
"""
from .geometry import virtual_position, cal_words, grid_size
from .scene import (FAULTS, PRESETS, Burst, Scene, Target, inject_fault,
                    make_scene, preset)
from .axis import Beats, beats_from_samples, samples_from_beats
