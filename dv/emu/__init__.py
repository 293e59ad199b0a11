# ============================================================================
# __init__.py : coherent channel emulator package
# ============================================================================
from .field import ChannelConfig, FieldInfo, generate, read_field
from .transmitter import FrameLayout, SYMBOL_RATE
