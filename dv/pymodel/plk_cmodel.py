"""Access to the bit-accurate C model's chain through ctypes"""

import ctypes
import os
import subprocess

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
MODEL_DIR = os.path.join(ROOT, "dv", "model")

STAGE_PIL = 3
STAGE_CPI = 4
STAGE_LLR = 5
TOK_START = 1
TOK_DATA = 2
TOK_CLOSE = 3


def build(out_dir):
    """Compile the model into a shared library unless it is up to date"""
    os.makedirs(out_dir, exist_ok=True)
    library = os.path.join(out_dir, "libplkmodel.so")
    sources = sorted(
        os.path.join(MODEL_DIR, name)
        for name in os.listdir(MODEL_DIR)
        if name.endswith(".c") and not name.endswith("_main.c")
    )
    headers = [os.path.join(MODEL_DIR, n) for n in os.listdir(MODEL_DIR) if n.endswith(".h")]
    newest = max(os.path.getmtime(p) for p in sources + headers)
    if not os.path.exists(library) or os.path.getmtime(library) < newest:
        subprocess.run(
            ["gcc", "-O2", "-std=c11", "-shared", "-fPIC", "-I" + MODEL_DIR, *sources, "-lm", "-o", library],
            check=True,
        )
    return library


def field(words, lsb, width, signed=False):
    value = 0
    for w, word in enumerate(words):
        value |= int(word) << (32 * w)
    value = (value >> lsb) & ((1 << width) - 1)
    if signed and value >> (width - 1):
        value -= 1 << width
    return value


def pack(fields):
    value = 0
    for lsb, width, item in fields:
        value |= (int(item) & ((1 << width) - 1)) << lsb
    return (ctypes.c_uint32 * 5)(*[(value >> (32 * w)) & 0xFFFFFFFF for w in range(5)])


class CModel:
    def __init__(self, out_dir, num_ctx=8, max_pilot_spacing=512):
        self.lib = ctypes.CDLL(build(out_dir))
        self.lib.plk_model_error.restype = ctypes.c_char_p
        self.lib.plk_chain_push.argtypes = [ctypes.c_int32, ctypes.c_int32, ctypes.c_int32, ctypes.c_uint32,
                                            ctypes.c_void_p]
        self.lib.plk_chain_push.restype = ctypes.c_int32
        if self.lib.plk_model_config(16, num_ctx, 256, max_pilot_spacing, 2048) < 0:
            raise RuntimeError(self.error())

    def error(self):
        return self.lib.plk_model_error().decode()

    def chain(self, fmt, freq_word, tsync_frame, tsync_fraction, first_frame, samples, context=0, channel=0):
        """Run one burst through the C chain and return its pilot and LLR outputs"""
        lib = self.lib
        lib.plk_chain_reset()
        cfg = fmt.cfg_word() | (fmt.sync_word << 32)
        start = pack([(0, 64, cfg), (72, 8, tsync_fraction), (80, 32, freq_word), (128, 32, tsync_frame)])
        if lib.plk_chain_push(TOK_START, context, channel, first_frame & 0xFFFFFFFF, ctypes.addressof(start)) < 0:
            raise RuntimeError(self.error())

        # Pack every argument up front and pass pointers into the array
        args = np.zeros((len(samples), 5), dtype=np.uint32)
        i_part = samples.real.astype(np.int64) & 0xFFFF
        q_part = samples.imag.astype(np.int64) & 0xFFFF
        args[:, 0] = (i_part | (q_part << 16)).astype(np.uint32)
        base = args.ctypes.data
        push = lib.plk_chain_push
        for n in range(len(samples)):
            if push(TOK_DATA, context, channel, (first_frame + n) & 0xFFFFFFFF, base + 20 * n) < 0:
                raise RuntimeError(self.error())
        return self.collect()

    def collect(self):
        lib = self.lib
        kind = ctypes.c_int32()
        ident = ctypes.c_int32()
        chan = ctypes.c_int32()
        frame = ctypes.c_uint32()
        arg = (ctypes.c_uint32 * 5)()
        blocks = []
        for index in range(lib.plk_stage_out_count(STAGE_PIL)):
            lib.plk_stage_out_get(STAGE_PIL, index, ctypes.byref(kind), ctypes.byref(ident), ctypes.byref(chan),
                                  ctypes.byref(frame), arg)
            if kind.value == TOK_DATA and field(arg, 33, 2) == 2:
                blocks.append({
                    "frame": frame.value,
                    "phs": field(arg, 35, 16),
                    "nu": field(arg, 51, 24, signed=True),
                    "curv": field(arg, 75, 20, signed=True),
                })
        llr = []
        for index in range(lib.plk_stage_out_count(STAGE_LLR)):
            lib.plk_stage_out_get(STAGE_LLR, index, ctypes.byref(kind), ctypes.byref(ident), ctypes.byref(chan),
                                  ctypes.byref(frame), arg)
            if kind.value == TOK_DATA and field(arg, 32, 1):
                llr.append(field(arg, 0, 8, signed=True))
        rc = []
        for index in range(lib.plk_stage_out_count(STAGE_CPI)):
            lib.plk_stage_out_get(STAGE_CPI, index, ctypes.byref(kind), ctypes.byref(ident), ctypes.byref(chan),
                                  ctypes.byref(frame), arg)
            if kind.value == TOK_DATA and field(arg, 32, 1):
                rc.append(field(arg, 0, 18, signed=True))
        updates = []
        count = lib.plk_upd_count()
        upd_frame = ctypes.c_uint32()
        freq = ctypes.c_int32()
        rate = ctypes.c_int32()
        for index in range(count):
            lib.plk_upd_get(index, ctypes.byref(ident), ctypes.byref(upd_frame), ctypes.byref(freq), ctypes.byref(rate))
            updates.append((upd_frame.value, freq.value, rate.value))
        ends = []
        code = ctypes.c_int32()
        for index in range(lib.plk_end_count()):
            lib.plk_end_get(index, ctypes.byref(ident), ctypes.byref(upd_frame), ctypes.byref(code))
            ends.append((upd_frame.value, code.value))
        for stage in range(6):
            lib.plk_stage_out_clear(stage)
        return {"blocks": blocks, "llr": llr, "rc": rc, "updates": updates, "ends": ends}
