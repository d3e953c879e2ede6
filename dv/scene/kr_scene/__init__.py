# ============================================================================
# kr_scene : radar frame generator for Karratha-RSP tests
# ============================================================================
"""Makes frames of point targets, noise, DC offsets and interference, and
turns them into AXI4-Stream beats, a descriptor, tuning values and RAM
images. See ``kr_scene.scene.make_scene``.
"""
from .geometry import virtual_position, cal_words, grid_size
from .scene import Target, Burst, Scene, make_scene, preset, PRESETS
from .axis import beats_from_samples, samples_from_beats
