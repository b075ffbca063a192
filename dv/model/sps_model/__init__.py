# =============================================================================
# __init__.py : reference model of the protection switching engine
# =============================================================================

from .block import Block, Latencies
from .counters import Counters, Flow, FlowLeg, Global, Group, Rx, cnt_sel
from .params import FlowParams, GlobalConfig
from .parser import Descriptor, lookup_key, parse_frame
