"""Inline commands, soft bits and expected outputs"""
import numpy as np
from cocotb.triggers import RisingEdge

from nrv_model import harq as harq_format
from nrv_model import job, params
from tb.top_jobs import coded_length, parity_problems

LANES = 64
ST_OK = 0
ST_PARAM_ERR = 1
ST_DMA_RD_ERR = 2
ST_LEN_ERR = 6
ST_SEQ_ERR = 7
PH_HARQ_RD = 3

# A bad command whose TB never comes may end either way, because a newer TB can reach it before its check
ST_BAD_WITHOUT_TB = (ST_PARAM_ERR, ST_SEQ_ERR)

CHECKED_FIELDS = ("tb_crc_ok", "resp", "phase", "C", "fail_count", "iter_min", "iter_max")


def command(tag, A, G, **fields):
    """Decode command with the usual defaults; fields override any descriptor field."""
    desc = job.descriptor(tag=tag & 0xFFFF, opcode=job.OP_DECODE, A=A, G=G, Qm=2, NL=1, max_iter=8, et_en=1,
                          offset=1, new_data=1)
    desc.update(fields)
    desc["tag"] &= 0xFFFF
    return desc


def sized_command(tag, bg2, sizes, rate, rng, **fields):
    """Decode command with a TB size drawn from sizes and G near the code rate."""
    a = int(sizes[int(rng.integers(len(sizes)))])
    g = coded_length(a, rate, fields.get("Qm", 2), fields.get("NL", 1))
    return command(tag, a, g, bg2=bg2, **fields)


def command_word(desc):
    return job.pack_descriptor(desc)


async def stream_until_decoding(env, commands):
    """Push every command after the first, stream every TB and wait until the first two decode."""
    for desc, _, _ in commands[1:]:
        await env.push(command_word(desc))
    for desc, soft, _ in commands:
        env.source.send(desc["tag"], soft)
    first_beats = sum(-(-desc["G"] // 64) for desc, _, _ in commands[:2])
    while env.source.sent_beats < first_beats:
        await RisingEdge(env.clk)
    await env.cycles(200)


def derive(desc):
    return params.derive(desc, LANES, job.OP_DECODE)


def harq_stride(desc):
    """Bytes between the HARQ buffers of consecutive code blocks, in the command's own format."""
    tbp = derive(desc)
    return params.harq_stride(tbp["NCB"], tbp["HARQ_FMT"])


def harq_bytes(desc):
    """Bytes of one HARQ buffer that a write-back covers, ceil(Ncb b / 8)."""
    tbp = derive(desc)
    return harq_format.buffer_bytes(tbp["NCB"], tbp["HARQ_FMT"])


def transmit(desc, rng, amplitude=24.0, sigma=8.0, tb=None):
    """TB bytes and the G soft bytes received for them over a Gaussian channel."""
    if tb is None:
        tb = rng.integers(0, 256, desc["A"] // 8, dtype=np.uint8).tobytes()
    encoded = job.encode_job(dict(desc, opcode=job.OP_ENCODE), tb, lanes=LANES)
    assert encoded["record"]["status"] == ST_OK, f"encode of tag {desc['tag']} refused"
    coded = np.asarray(encoded["coded"], dtype=np.int64)
    llr = amplitude * (1 - 2 * coded) + sigma * rng.standard_normal(len(coded))
    soft = np.clip(np.rint(llr), -128, 127).astype(np.int8)
    return tb, soft.tobytes()


def expect_decode(desc, soft, harq=None, status=ST_OK):
    """Model output of one command decoded from exactly G soft bytes."""
    assert len(soft) == desc["G"]
    result = job.decode_job(desc, np.frombuffer(bytes(soft), dtype=np.uint8), harq, lanes=LANES)
    record = result["record"]
    if record["status"] != ST_OK:
        return expect_empty(desc["tag"], record["status"], C=0)
    fields = {name: record[name] for name in CHECKED_FIELDS}
    return {"tag": desc["tag"], "status": status, "payload": result["output"], "fields": fields,
            "harq": result["harq"], "tbp": result["tbp"], "desc": desc, "blocks": result["blocks"]}


def expect_dma_error(desc, soft, phase, resp, harq=None):
    """Outputs that a command may give after one DMA error, one for each set of code blocks decoded first.

    The payload keeps its length and its bytes are undefined.
    """
    result = job.decode_job(desc, np.frombuffer(bytes(soft), dtype=np.uint8), harq, lanes=LANES)
    count = result["tbp"]["C"]
    choices = []
    for decoded in (tuple(range(length)) for length in range(count + 1)):
        for tb_crc_ok in ((None, 0) if len(decoded) == count else (None,)):
            record = job.failed_record(desc, result, phase, resp, decoded, tb_crc_ok=tb_crc_ok)
            fields = {name: record[name] for name in CHECKED_FIELDS}
            choices.append(expect_failed(desc["tag"], record["status"], desc["A"] // 8, **fields))
    return either(*choices)


def expect_empty(tag, status, **fields):
    """Output of a command that ends with one beat without payload."""
    return {"tag": tag & 0xFFFF, "status": status, "payload": None, "fields": fields, "harq": {}}


def expect_failed(tag, status, length, **fields):
    """Output of a command that failed after it started: its payload length is kept, its bytes are undefined."""
    return {"tag": tag & 0xFFFF, "status": status, "payload": ("undefined", length), "fields": fields, "harq": {}}


def padded(soft, count, length):
    """First count soft bytes followed by zero LLRs up to length."""
    return bytes(soft[:count]) + bytes(length - count)


def _mismatches(name, want, got):
    problems = []
    allowed = want["status"] if isinstance(want["status"], tuple) else (want["status"],)
    if got["status"] not in allowed:
        problems.append(f"{name}: status {got['status']}, expected {' or '.join(map(str, allowed))}")
    if want["payload"] is None:
        if not got["empty"] or got["beats"] != 1:
            problems.append(f"{name}: {got['beats']} beats and {len(got['payload'])} bytes, expected one beat with "
                            "TKEEP zero")
    elif isinstance(want["payload"], tuple):
        if len(got["payload"]) != want["payload"][1]:
            problems.append(f"{name}: payload of {len(got['payload'])} bytes, expected {want['payload'][1]}")
    elif "desc" in want and got["status"] == ST_OK and got["fail_count"] == 0:
        # Every code block is good, so each must be a codeword of the base graph
        count = want["tbp"]["C"]
        problems += [f"{name}: {problem}" for problem in
                     parity_problems(want["desc"], want["tbp"], got["payload"], [True] * count, got["tb_crc_ok"],
                                     want["blocks"])]
    if isinstance(want["payload"], (bytes, bytearray)) and got["payload"] != want["payload"]:
        length = min(len(got["payload"]), len(want["payload"]))
        first = next((i for i in range(length) if got["payload"][i] != want["payload"][i]), length)
        problems.append(f"{name}: payload of {len(got['payload'])} bytes differs from the model's "
                        f"{len(want['payload'])} from byte {first}")
    for field, value in want["fields"].items():
        if got[field] != value:
            problems.append(f"{name}: {field} {got[field]}, expected {value}")
    return problems


def either(*choices):
    """Expectation met by any one of several outcomes."""
    return {"tag": choices[0]["tag"], "choices": choices}


def compare(expected, seen, log=None):
    """Mismatches between the expected and seen outputs, in command order."""
    problems = []
    if len(seen) != len(expected):
        problems.append(f"{len(seen)} TLAST beats for {len(expected)} commands")
    for index, (want, got) in enumerate(zip(expected, seen)):
        name = f"command {index} (tag {want['tag']})"
        if got["tag"] != want["tag"]:
            problems.append(f"{name}: TLAST beat carries tag {got['tag']}")
            continue
        found = [_mismatches(name, choice, got) for choice in want.get("choices", [want])]
        found = min(found, key=len)
        if log and not found:
            log.info("checked tag %d: status %d, %d bytes", want["tag"], got["status"], len(got["payload"]))
        problems += found
    return problems
