import pyuvm

from test_host import ResetMidTrafficBase


@pyuvm.test()
class PowerCutMidProgram(ResetMidTrafficBase):
    power_cut = True
    tear_mode = "garbage"
    chunk_base = 40
