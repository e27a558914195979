"""Transaction-level reference model of the Cooma-LLC slice."""

from .axi import FIXED, INCR, OKAY, RESERVED, SLVERR, WRAP, Burst, supported
from .llc import LlcModel
from .scoreboard import Scoreboard, Transaction
