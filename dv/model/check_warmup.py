import os

# Threaded BLAS spins and stalls on a loaded machine, and every product here is small.
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import importlib

import numpy as np

import msn_hd_decoder_model as dm
import msn_model as mm


# WARM-UP BY CHECK
# galois compiles the arithmetic of a field, and the roots search behind a BCH code, on first use in
# every process. Each call below runs that first use on a small word.
def _check_tx() -> None:
    import check_tx
    for t in mm.T_VALUES:
        word = np.zeros((1, 511), np.uint8)
        word[0, 5] = 1
        check_tx.hd_code(t).detect(word)


def _check_sd_tx() -> None:
    import check_tx
    word = np.zeros((1, 255), np.uint8)
    word[0, 5] = 1
    check_tx.sd_code().detect(word)


def _check_dec() -> None:
    for m in mm.M_VALUES:
        for t in mm.T_VALUES:
            dm._galois_powers(m, t)
    m, t = mm.M_VALUES[0], mm.T_VALUES[0]
    component = np.zeros((1, 2 * m), np.uint8)
    component[0, [3, 300]] = 1
    dm._galois_bm_decode(dm._galois_syndromes(component, m, t), m, t)


WARMUPS = {"check_tx": _check_tx, "check_sd_tx": _check_sd_tx, "check_dec": _check_dec}


def warm(kinds) -> None:
    for kind in kinds:
        # A failure is left to the check itself, which makes the same calls and reports it.
        try:
            importlib.import_module(kind)
            WARMUPS.get(kind, lambda: None)()
        except Exception:
            pass
