from .crc import crc_passes, crc_register
from .encoder import Codeword, encode, interleaver_random, transmitted_bits
from .fixed import DecodeResult, HalfOut, decode, schedule, siso_half
from .job import Job, Params, Status, config_error
from .stream import Beat, ChannelBlock, condition, depuncture, llr_count, noisy_llrs, output_beats, pack_beats
from .trellis import maxstar, trellis, wrap
from .floating import decode_float
from .top import AtdModel, Completion
