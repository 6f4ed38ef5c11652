import json
import os

from params import Params, signed


def load_meta(out, name):
    path = os.path.join(out, name)
    if not os.path.isfile(path):
        raise SystemExit(f"FAIL missing {path}")
    with open(path) as handle:
        data = json.load(handle)
    meta = data["meta"]
    params = Params(lanes=meta["lanes"], n_max=meta["n_max"], m_max=meta["m_max"])
    return data, params


def read_records(out, params):
    path = os.path.join(out, "out.txt")
    if not os.path.isfile(path):
        raise SystemExit(f"FAIL missing {path}")
    records = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split()
            if len(fields) != 3:
                raise SystemExit(f"FAIL {path}:{number}: cannot parse '{line}'")
            try:
                cycle, last, user = int(fields[0]), int(fields[1]), int(fields[2], 16)
            except ValueError:
                raise SystemExit(f"FAIL {path}:{number}: cannot parse '{line}'")
            if last:
                record = params.unpack_tuser_out(user)
                record["cycle"] = cycle
                record["est"] = signed(record["est"], 32)
                record["step"] = signed(record["step"], 32)
                records.append(record)
    return records
