# =============================================================================
# __init__.py : reference model of the PTP core
# =============================================================================

from .match import Matcher, MatchConfig, PtpMessage, Sample, Stamp, port_identity
from .plant import Grandmaster, Plant, Tod, delay_req
from .servo import FreqUpdate, Servo, ServoConfig, Step

from .core import CycleOutputs, PtpCore
from .records import Record, record_from_words, record_words
