from . import banks, blind, budget, coding, coreset, crc, decoder, encoder, float_list
from . import occasions, planner
from . import reference, stimulus, tables
from .blind import Candidate, CandidateRecord, DecodeJob, run_job
from .coreset import Region
from .decoder import DecodeResult, decode
from .planner import dci_plan, plain_plan
