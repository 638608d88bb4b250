from . import bilinear, dcache, dma, mx, path, vec
from .machine import Build, Machine

CLASS_MODULES = (bilinear, dcache, dma, mx, path, vec)


def new_machine(memory, registers, build=None, spm_seed=None):
    """A machine with every instruction class registered."""
    return Machine(memory, registers, build or Build(), spm_seed=spm_seed)
