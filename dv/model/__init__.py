"""Transaction-level reference model of the Umangite-LL link layer."""

from .crc import crc64_xz, crc8_block
from .fec import FecDecodeResult, rs_decode_flit, rs_encode_flit, rs_parity
from .flit import (
    FLIT_BYTES,
    FlitError,
    LaneJudgement,
    LinkControl,
    build_flit,
    check_flit,
    crc_only_pattern,
    flit_header,
    judge_lanes,
    lane_burst,
    parse_flit,
)
from .framing import DecodeError, FlitDecoder, FramingEncoder, Record
from .lanes import (
    AlignBlock,
    BlockLock,
    keystream_words,
    stripe,
    unstripe,
)
from .replay import ReceiverModel, TransmitterModel

__all__ = [
    "AlignBlock",
    "BlockLock",
    "DecodeError",
    "FLIT_BYTES",
    "FecDecodeResult",
    "FlitDecoder",
    "FlitError",
    "FramingEncoder",
    "LaneJudgement",
    "LinkControl",
    "ReceiverModel",
    "Record",
    "TransmitterModel",
    "build_flit",
    "check_flit",
    "crc64_xz",
    "crc8_block",
    "crc_only_pattern",
    "flit_header",
    "judge_lanes",
    "keystream_words",
    "lane_burst",
    "parse_flit",
    "rs_decode_flit",
    "rs_encode_flit",
    "rs_parity",
    "stripe",
    "unstripe",
]
