# ============================================================================
# test_model.py : reference model self-checks under cocotb
# ============================================================================

import cocotb

import model_cases


@cocotb.test()
async def model_cases_pass(dut):
    for case in model_cases.CASES:
        dut._log.info(case.__name__)
        case()
