# =============================================================================
# banks.py : coefficient bank state as firmware sees it
# =============================================================================

from .actuator import identity_set

WRITTEN = "written"
REFUSED_ACTIVE = "active"
REFUSED_PROTECTED = "protected"


class Banks:
    """Both banks, the active index and the last good index.

    The running row of the access rules depends on the supervisor and is
    handled by the cases that start adaptation.
    """

    def __init__(self):
        self.sets = [identity_set(), identity_set()]
        self.active = 0
        self.last_good = 0

    @property
    def shadow(self):
        return 1 - self.active

    def active_set(self):
        return self.sets[self.active].copy()

    def write_outcome(self, bank):
        if bank == self.active:
            return REFUSED_ACTIVE
        if bank == self.last_good:
            return REFUSED_PROTECTED
        return WRITTEN

    def write(self, bank, slot, part, value):
        outcome = self.write_outcome(bank)
        if outcome == WRITTEN:
            self.sets[bank][slot, part] = value
        return outcome

    def swap(self):
        self.active = self.shadow
        self.last_good = self.active

    def structure_change(self, held=()):
        """Identity load of a structure change, then the operations that met it.

        An operation held at the edge of the load, or arriving in its cycle,
        is taken one edge later on the roles that the load left. held names
        them in order ("swap", "copy").
        """
        self.sets[self.shadow] = identity_set()
        self.swap()
        for operation in held:
            getattr(self, operation)()

    def copy(self):
        if self.shadow == self.last_good:
            return REFUSED_PROTECTED
        self.sets[self.shadow] = self.active_set()
        return WRITTEN

    def status(self):
        verified = int(self.active == self.last_good)
        return self.active | (self.last_good << 1) | (verified << 2)


def word(value):
    """A slot component as written on APB: the 18-bit pattern in bits [17:0]."""
    return int(value) & 0x3FFFF


def read_word(value):
    """A slot component as read on APB: sign-extended to 32 bits."""
    return int(value) & 0xFFFFFFFF

