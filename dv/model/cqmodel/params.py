"""Build parameters and derived figures."""

RECORDS_PER_FRAME = 512
CHECK_CYCLES_PER_PORT = 24
FC_COLUMNS = 32


class Params:
    def __init__(self, variant=0, num_ports=None, tconts=None, onus=None, fc_channels=None):
        self.variant = variant
        self.num_ports = num_ports if num_ports else (16 if variant else 8)
        self.tconts = tconts if tconts else (512 if variant else 1024)
        self.onus = onus if onus else (128 if variant else 256)
        self.id_w = 12 if variant else 14
        self.frame = 19440 if variant else 38880
        self.max_grant = 19440 if variant else 16383
        self.ploamu = 13 if variant else 12
        self.header = 5 if variant else 2
        self.fc_channels = fc_channels if fc_channels else (32 if variant else 64)
        self.split = self.max_grant - self.ploamu
        self.records = RECORDS_PER_FRAME
        self.check_cycles = CHECK_CYCLES_PER_PORT * self.num_ports

    @classmethod
    def from_generics(cls, generics):
        """Build from a dict of NAME=VALUE parameters (missing names take defaults)."""
        return cls(
            variant=int(generics.get("VARIANT", 0)),
            num_ports=int(generics["NUM_PORTS"]) if "NUM_PORTS" in generics else None,
            tconts=int(generics["TCONTS_PER_PORT"]) if "TCONTS_PER_PORT" in generics else None,
            onus=int(generics["ONUS_PER_PORT"]) if "ONUS_PER_PORT" in generics else None,
            fc_channels=(int(generics["FORECAST_CHANNELS"]) if "FORECAST_CHANNELS" in generics
                         else None),
        )

    def init_bound(self):
        """Clock cycles from the end of reset to the end of the init sweep, at most."""
        return max(self.tconts * self.num_ports // 4, FC_COLUMNS * self.fc_channels) + 64

    def engine_of(self, port):
        return 0 if port < self.num_ports // 2 else 1

    def __repr__(self):
        return (f"Params(variant={self.variant}, num_ports={self.num_ports}, "
                f"tconts={self.tconts}, onus={self.onus}, fc_channels={self.fc_channels})")
