"""Transaction-level reference model of the Knighton-LLC block."""

from .axi import AtomicOp, Burst, Hint, Resp, User, expand, port_error, split_lines, user
from .config import FULL, LAYOUT, SMALL, KnConfig
from .ledger import LedgerBranches, LedgerLimit, LedgerRequest, Outcome, PartitionLedger
from .llc import LlcModel, initial_line
from .memport import MemoryPortChecker
from .quota import QuotaChecker
from .store import ModelError

__all__ = [
    "AtomicOp",
    "Burst",
    "FULL",
    "Hint",
    "KnConfig",
    "LAYOUT",
    "LedgerBranches",
    "LedgerLimit",
    "LedgerRequest",
    "LlcModel",
    "MemoryPortChecker",
    "ModelError",
    "Outcome",
    "PartitionLedger",
    "QuotaChecker",
    "Resp",
    "SMALL",
    "User",
    "expand",
    "initial_line",
    "port_error",
    "split_lines",
    "user",
]
