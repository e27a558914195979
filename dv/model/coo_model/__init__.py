"""Transaction-level reference model of the Cooma-LLC slice."""

from .axi import DECERR, FIXED, INCR, OKAY, RESERVED, SLVERR, WRAP, Burst, supported
from .llc import FailingWritebackLine, LlcModel
from .scoreboard import Scoreboard, Transaction
