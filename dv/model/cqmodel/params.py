"""Build parameters and derived figures."""

from . import fec

RECORDS_PER_FRAME = 512
CHECK_CYCLES_PER_PORT = 24
FC_COLUMNS = 32

# Figures per variant: XGS-PON, GPON, 25G/50G
DEFAULT_PORTS = (8, 16, 8)
DEFAULT_TCONTS = (1024, 512, 1024)
DEFAULT_ONUS = (256, 128, 256)
DEFAULT_FC_CHANNELS = (64, 32, 64)
ID_WIDTH = (14, 12, 14)
FRAME_UNITS = (38880, 19440, 48600)
MAX_GRANT = (16383, 19440, 16383)


class Params:
    def __init__(self, variant=0, num_ports=None, tconts=None, onus=None, fc_channels=None):
        if variant not in fec.VARIANTS:
            raise ValueError(f"variant {variant} is not 0, 1 or 2")
        self.variant = variant
        self.num_ports = num_ports if num_ports else DEFAULT_PORTS[variant]
        self.tconts = tconts if tconts else DEFAULT_TCONTS[variant]
        self.onus = onus if onus else DEFAULT_ONUS[variant]
        self.id_w = ID_WIDTH[variant]
        self.frame = FRAME_UNITS[variant]
        self.max_grant = MAX_GRANT[variant]
        self.ploamu = fec.PLOAMU[variant]
        self.header = fec.header_units(variant, 0)
        self.shift_max = fec.SHIFT_MAX[variant]
        self.fc_channels = fc_channels if fc_channels else DEFAULT_FC_CHANNELS[variant]
        self.split = self.max_grant - self.ploamu
        self.records = RECORDS_PER_FRAME
        self.check_cycles = self.num_ports * (self.onus + CHECK_CYCLES_PER_PORT)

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

    def ploamu_of(self, shift=0):
        """PLOAMU_o of an ONU at rate shift `shift`."""
        return fec.ploamu(self.variant, shift)

    def header_of(self, shift=0):
        """XGEM header allowance H of the PI update at rate shift `shift`."""
        return fec.header_units(self.variant, shift)

    def __repr__(self):
        return (f"Params(variant={self.variant}, num_ports={self.num_ports}, "
                f"tconts={self.tconts}, onus={self.onus}, fc_channels={self.fc_channels})")
